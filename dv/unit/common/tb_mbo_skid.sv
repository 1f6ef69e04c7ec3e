// Skid slice testbench

module tb_mbo_skid;

  localparam int WATCHDOG_CYCLES = 1_000_000;

  localparam int WIDTH = 12;
  localparam int CYCLES = 20000;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic                    in_ready;
  logic        [WIDTH-1:0] in_data;
  logic                    out_valid;
  logic                    out_ready;
  logic        [WIDTH-1:0] out_data;

  logic        [WIDTH-1:0] model            [$];
  int unsigned             seed;
  int                      cycle;
  int                      pushes;
  int                      full_cycles;
  int                      streaming_cycles;
  int                      in_percent;
  int                      out_percent;
  logic                    ready_probe;

  mbo_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_skid: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_skid: seed %0d", seed);
    clk       = 1'b0;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (cycle < CYCLES) begin
      @(posedge clk);

      // Compare against a two-entry queue model
      if (in_ready != (model.size() < 2)) begin
        fail($sformatf("in_ready %0b with %0d held at cycle %0d", in_ready, model.size(), cycle));
      end
      if (out_valid != (model.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d held at cycle %0d", out_valid, model.size(), cycle));
      end
      if (out_valid && out_data != model[0]) begin
        fail($sformatf("out_data %h, expected %h at cycle %0d", out_data, model[0], cycle));
      end

      if (model.size() == 2) full_cycles++;
      if (in_valid && in_ready && out_valid && out_ready) streaming_cycles++;
      if (out_valid && out_ready) void'(model.pop_front());
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end

      cycle++;
      if (cycle % 400 == 0) begin
        in_percent  = $urandom_range(0, 2) * 50;
        out_percent = $urandom_range(0, 2) * 50;
      end
      if (cycle % 5000 == 0) $display("cycle %0d, %0d pushes", cycle, pushes);

      // Hold a refused push, otherwise offer new data
      if (!(in_valid && !in_ready)) begin
        in_valid <= $urandom_range(1, 100) <= in_percent;
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= $urandom_range(1, 100) <= out_percent;

      // Check that in_ready ignores out_ready within the cycle
      @(negedge clk);
      ready_probe = in_ready;
      out_ready   = !out_ready;
      #1;
      if (in_ready != ready_probe) fail("in_ready follows out_ready combinationally");
      out_ready = !out_ready;
    end

    if (full_cycles == 0) fail("skid entry never used");
    if (streaming_cycles < 1000) fail($sformatf("only %0d streaming cycles", streaming_cycles));
    $display("done, %0d pushes, %0d full cycles, %0d streaming cycles", pushes, full_cycles,
             streaming_cycles);
    $display("PASS tb_mbo_skid");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbo_skid: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_mbo_skid watchdog");
  end

endmodule

// FIFO test case

module tb_mbo_fifo_case #(
    parameter int    WIDTH  = 8,
    parameter int    DEPTH  = 4,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "fifo"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam bit RAM_BACKED = DEPTH * WIDTH > 4096;

  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic                   out_valid;
  logic                   out_ready;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  logic [      WIDTH-1:0] model            [$];
  int                     cycle;
  int                     pushes;
  int                     pops;
  int                     full_cycles;
  int                     empty_cycles;
  int                     streaming_cycles;
  int                     in_percent;
  int                     out_percent;
  logic                   ready_probe;
  bit                     ram_used;

  mbo_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_fifo: %s: %s", NAME, reason);
    $fatal(1, "%s: %s", NAME, reason);
  endtask

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // Pick traffic mix for the next phase
  function automatic void pick_phase();
    case ($urandom_range(
        0, 5
    ))
      0: begin
        in_percent  = 100;
        out_percent = 100;
      end
      1: begin
        in_percent  = 90;
        out_percent = 30;
      end
      2: begin
        in_percent  = 30;
        out_percent = 90;
      end
      3: begin
        in_percent  = 100;
        out_percent = 0;
      end
      4: begin
        in_percent  = 0;
        out_percent = 100;
      end
      default: begin
        in_percent  = 50;
        out_percent = 50;
      end
    endcase
  endfunction

  // Track RAM use in deep configurations
  if (RAM_BACKED) begin : g_ram_probe
    always @(posedge clk) begin
      if (u_dut.g_ram.ram_count != '0) begin
        ram_used <= 1'b1;
      end
    end
  end else begin : g_flop_probe
    assign ram_used = 1'b0;
  end

  // Compare against the queue model and drive the next cycle
  initial begin
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    done      = 1'b0;
    cycle     = 0;
    wait (rst_n);
    pick_phase();

    while (cycle < CYCLES) begin
      @(posedge clk);
      if (count != COUNT_WIDTH'(model.size())) begin
        fail($sformatf("count %0d, model holds %0d at cycle %0d", count, model.size(), cycle));
      end
      if (in_ready != (model.size() < DEPTH)) begin
        fail($sformatf("in_ready %0b with %0d stored at cycle %0d", in_ready, model.size(), cycle));
      end
      if (out_valid != (model.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d stored at cycle %0d", out_valid, model.size(), cycle
             ));
      end
      if (out_valid && out_data != model[0]) begin
        fail($sformatf("out_data %h, expected %h at cycle %0d", out_data, model[0], cycle));
      end

      if (model.size() == DEPTH) full_cycles++;
      if (model.size() == 0) empty_cycles++;
      if (in_valid && in_ready && out_valid && out_ready) streaming_cycles++;

      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end

      cycle++;
      if (cycle % 500 == 0) pick_phase();
      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d pushes, %0d pops", NAME, cycle, pushes, pops);
      end

      // Hold a refused push, otherwise offer new data
      if (!(in_valid && !in_ready)) begin
        in_valid <= $urandom_range(0, 99) < in_percent;
        in_data  <= random_data();
      end
      out_ready <= $urandom_range(0, 99) < out_percent;

      // Check that in_ready ignores out_ready within the cycle
      @(negedge clk);
      ready_probe = in_ready;
      out_ready   = !out_ready;
      #1;
      if (in_ready != ready_probe) fail("in_ready follows out_ready combinationally");
      out_ready = !out_ready;
    end

    if (full_cycles == 0) fail("never filled");
    if (empty_cycles == 0) fail("never emptied");
    if (streaming_cycles < 100) begin
      fail($sformatf("only %0d cycles pushed and popped together", streaming_cycles));
    end
    if (RAM_BACKED && !ram_used) fail("RAM storage never used");
    $display("%s: done, %0d pushes, %0d full cycles, %0d streaming cycles", NAME, pushes,
             full_cycles, streaming_cycles);
    done = 1'b1;
  end

endmodule

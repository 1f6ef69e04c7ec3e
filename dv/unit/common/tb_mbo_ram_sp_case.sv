// Single-port RAM test case

module tb_mbo_ram_sp_case #(
    parameter int    DEPTH  = 64,
    parameter int    WIDTH  = 32,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "sp"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int ADDRESS_WIDTH = $clog2(DEPTH);

  logic                     en;
  logic                     we;
  logic [ADDRESS_WIDTH-1:0] addr;
  logic [        WIDTH-1:0] wdata;
  logic [        WIDTH-1:0] rdata;

  logic [        WIDTH-1:0] model         [DEPTH];
  bit                       written       [DEPTH];
  bit                       read_pending;
  bit                       read_known;
  logic [        WIDTH-1:0] expected;
  int                       cycle;
  int                       reads_checked;
  int                       holds_checked;
  int                       window_base;
  int                       high_reads;
  bit                       read_high;

  mbo_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_ram: %s: %s", NAME, reason);
    $fatal(1, "%s: %s", NAME, reason);
  endtask

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // Pick addresses mostly in a small window so reads find written rows
  function automatic logic [ADDRESS_WIDTH-1:0] random_address();
    if ($urandom_range(0, 3) == 0) return ADDRESS_WIDTH'($urandom_range(0, DEPTH - 1));
    return ADDRESS_WIDTH'((window_base + $urandom_range(0, 15)) % DEPTH);
  endfunction

  initial begin
    en   = 1'b0;
    we   = 1'b0;
    addr = '0;
    done = 1'b0;
    wait (rst_n);

    while (cycle < CYCLES) begin
      @(posedge clk);

      // Check the read issued last cycle, or the held value
      if (read_pending) begin
        if (read_known) begin
          if (rdata != expected) begin
            fail($sformatf("rdata %h, expected %h at cycle %0d", rdata, expected, cycle));
          end
          reads_checked++;
          if (read_high) high_reads++;
        end
      end else if (read_known && !en) begin
        if (rdata != expected) begin
          fail($sformatf("rdata %h changed from %h while idle at cycle %0d", rdata, expected, cycle
               ));
        end
        holds_checked++;
      end

      // Apply this cycle's operation to the model
      read_pending = en && !we;
      if (en && !we) begin
        read_known = written[addr];
        read_high  = addr >= ADDRESS_WIDTH'(DEPTH - DEPTH / 8);
        expected   = model[addr];
      end
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
        read_known    = 1'b0;
      end

      cycle++;
      if (cycle % 1000 == 0) window_base = $urandom_range(0, DEPTH - 1);
      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d reads checked, %0d holds checked", NAME, cycle, reads_checked,
                 holds_checked);
      end

      // Drive the next operation
      en    <= $urandom_range(0, 2) != 0;
      we    <= $urandom_range(0, 1) == 0;
      addr  <= random_address();
      wdata <= random_data();
    end

    if (high_reads < 50) fail($sformatf("only %0d reads checked in the top eighth", high_reads));
    if (reads_checked < CYCLES / 10) fail($sformatf("only %0d reads checked", reads_checked));
    if (holds_checked < CYCLES / 40) fail($sformatf("only %0d holds checked", holds_checked));
    $display("%s: done, %0d reads and %0d holds checked", NAME, reads_checked, holds_checked);
    done = 1'b1;
  end

endmodule

// Two-port RAM test case

module tb_mbo_ram_1r1w_case #(
    parameter int    DEPTH  = 64,
    parameter int    WIDTH  = 32,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "1r1w"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int WINDOW_ROWS = 16;

  `include "dv/unit/common/tb_mbo_ram_case_stim.svh"

  logic [        WIDTH-1:0] model              [DEPTH];
  bit                       written            [DEPTH];
  bit                       read_pending;
  bit                       read_known;
  logic [        WIDTH-1:0] expected;
  int                       cycle;
  int                       reads_checked;
  int                       holds_checked;
  int                       collisions_checked;
  bit                       collision;
  int                       window_base;
  int                       high_reads;
  bit                       read_high;
  logic [ADDRESS_WIDTH-1:0] next_raddr;
  logic [ADDRESS_WIDTH-1:0] next_waddr;

  mbo_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_ram: %s: %s", NAME, reason);
    $fatal(1, "%s: %s", NAME, reason);
  endtask

  initial begin
    re    = 1'b0;
    we    = 1'b0;
    raddr = '0;
    waddr = '0;
    done  = 1'b0;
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
          if (collision) collisions_checked++;
        end
      end else if (read_known && !re) begin
        if (rdata != expected) begin
          fail($sformatf("rdata %h changed from %h while idle at cycle %0d", rdata, expected, cycle
               ));
        end
        holds_checked++;
      end

      // Read before write so a same-address read sees the old data
      read_pending = re;
      if (re) begin
        read_known = written[raddr];
        read_high  = raddr >= ADDRESS_WIDTH'(DEPTH - DEPTH / 8);
        expected   = model[raddr];
        collision  = we && waddr == raddr;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end

      cycle++;
      if (cycle % 1000 == 0) window_base = $urandom_range(0, DEPTH - 1);
      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d reads, %0d collisions, %0d holds checked", NAME, cycle,
                 reads_checked, collisions_checked, holds_checked);
      end

      // Drive the next operations, sometimes on the same address
      next_raddr = random_address(window_base, WINDOW_ROWS);
      next_waddr = ($urandom_range(0, 7) == 0) ? next_raddr :
          random_address(window_base, WINDOW_ROWS);
      re    <= $urandom_range(0, 2) != 0;
      we    <= $urandom_range(0, 2) != 0;
      raddr <= next_raddr;
      waddr <= next_waddr;
      wdata <= random_data();
    end

    if (high_reads < 50) fail($sformatf("only %0d reads checked in the top eighth", high_reads));
    if (reads_checked < CYCLES / 10) fail($sformatf("only %0d reads checked", reads_checked));
    if (holds_checked < CYCLES / 40) fail($sformatf("only %0d holds checked", holds_checked));
    if (collisions_checked < 100)
      fail($sformatf("only %0d collisions checked", collisions_checked));
    $display("%s: done, %0d reads, %0d collisions and %0d holds checked", NAME, reads_checked,
             collisions_checked, holds_checked);
    done = 1'b1;
  end

endmodule

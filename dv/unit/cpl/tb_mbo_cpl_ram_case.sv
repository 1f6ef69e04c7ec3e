// Registered-write RAM test case

module tb_mbo_cpl_ram_case #(
    parameter int    DEPTH  = 1088,
    parameter int    WIDTH  = 11,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "ram"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int WINDOW_ROWS = 8;

  `include "dv/unit/common/tb_mbo_ram_case_stim.svh"

  logic [        WIDTH-1:0] model            [DEPTH];
  bit                       written          [DEPTH];
  int                       written_cycle    [DEPTH];
  bit                       read_pending;
  bit                       read_known;
  logic [        WIDTH-1:0] expected;
  int                       cycle;
  int                       reads_checked;
  int                       fresh_reads;
  int                       same_cycle_reads;
  int                       holds_checked;
  int                       window_base;
  logic [ADDRESS_WIDTH-1:0] next_raddr;
  logic [ADDRESS_WIDTH-1:0] last_waddr;

  mbo_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .WRITE_STAGE(1'b1)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_cpl_ram: %s: %s", NAME, reason);
    $fatal(1, "%s: %s", NAME, reason);
  endtask

  initial begin
    re         = 1'b0;
    we         = 1'b0;
    raddr      = '0;
    waddr      = '0;
    wdata      = '0;
    done       = 1'b0;
    last_waddr = '0;
    wait (rst_n);

    while (cycle < CYCLES) begin
      @(posedge clk);

      // Check last cycle's read, or that the output held
      if (read_pending && read_known) begin
        if (rdata != expected) begin
          fail($sformatf("rdata %h, expected %h at cycle %0d", rdata, expected, cycle));
        end
        reads_checked++;
      end else if (!read_pending && read_known && !re) begin
        if (rdata != expected) fail($sformatf("rdata changed while idle at cycle %0d", cycle));
        holds_checked++;
      end

      // Sample the model before this cycle's write, as the RAM returns old data
      read_pending = re;
      if (re) begin
        read_known = written[raddr];
        expected   = model[raddr];
        if (written[raddr] && written_cycle[raddr] == cycle - 1) fresh_reads++;
        if (we && waddr == raddr) same_cycle_reads++;
      end
      if (we) begin
        model[waddr]         = wdata;
        written[waddr]       = 1'b1;
        written_cycle[waddr] = cycle;
        last_waddr           = waddr;
      end

      cycle++;
      if (cycle % 500 == 0) window_base = $urandom_range(0, DEPTH - 1);
      if (cycle % 10000 == 0) begin
        $display("%s: cycle %0d, %0d reads, %0d one cycle after their write", NAME, cycle,
                 reads_checked, fresh_reads);
      end

      // Drive the next cycle, often reading the row just written
      next_raddr = ($urandom_range(0, 3) == 0) ? last_waddr :
          random_address(window_base, WINDOW_ROWS);
      re    <= $urandom_range(0, 2) != 0;
      we    <= $urandom_range(0, 2) != 0;
      raddr <= next_raddr;
      waddr <= ($urandom_range(0, 7) == 0) ? next_raddr : random_address(window_base, WINDOW_ROWS);
      wdata <= random_data();
    end

    if (reads_checked < CYCLES / 10) fail($sformatf("only %0d reads checked", reads_checked));
    if (fresh_reads < 200) fail($sformatf("only %0d reads right after their write", fresh_reads));
    if (same_cycle_reads < 50) fail($sformatf("only %0d same-cycle reads", same_cycle_reads));
    if (holds_checked < 100) fail($sformatf("only %0d holds checked", holds_checked));
    $display("%s: done, %0d reads, %0d right after their write, %0d in the write cycle", NAME,
             reads_checked, fresh_reads, same_cycle_reads);
    done = 1'b1;
  end

endmodule

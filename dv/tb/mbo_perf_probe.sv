// Write path load probe

module mbo_perf_probe (
    input logic clk,
    input logic window
);

  import mbo_pkg::*;

  localparam int CONTEXTS = mbo_wr_pkg::WR_CONTEXTS;
  localparam int WR_IDS = ID_WR_NUM;
  localparam int FULL_LEN = CHUNK_BYTES / HBEAT_BYTES - 1;

  typedef enum int {
    CYCLES,
    CPL_REQ,
    CPL_REQ_STALL,
    D2H_VALID,
    D2H_BEAT,
    D2H_STALL,
    D2H_PACKET,
    HOST_W_BEAT,
    HOST_W_STALL,
    HOST_W_IDLE,
    HOST_AW,
    HOST_AW_STALL,
    WR_W_BEAT,
    WR_AW,
    WR_AW_FULL,
    WR_AW_STALL,
    DESC_WAIT,
    DESC_WAIT_QUEUE,
    DESC_WAIT_AW,
    DESC_WAIT_ID,
    IDS_BUSY_SUM,
    IDS_ALL_BUSY,
    WALK_REQ,
    WALK_REQ_STALL,
    WALK_REQ_FULL,
    WALK_REQ_PART,
    WALK_REQ_PROBE,
    WALK_RSP,
    WALK_OWED_SUM,
    WALK_WAIT,
    IN_WAIT,
    IN_WAIT_ROOM,
    IN_WAIT_NEW,
    IN_WAIT_EVICT_DUE,
    EVICT_DUE,
    EVICT_DUE_BUSY,
    EVICT_DUE_WALKING,
    EVICT,
    EVICT_WAITS,
    EVICT_WAIT_REQ,
    EVICT_WAIT_RSP,
    EVICT_WAIT_HELD,
    EVICT_WAIT_LONG,
    EVICT_WAIT_MAX,
    EVICT_RELEASE,
    EVICT_NEXT_PACKET,
    CTX_OPEN_SUM,
    DRAIN,
    DRAIN_STALL,
    DRAIN_DONE,
    NUM_COUNTS
  } count_e;

  longint unsigned counts[NUM_COUNTS];
  longint unsigned wait_length;
  bit              due_q;
  bit              d2h_evict_hold_q;
  bit              d2h_released_q;
  bit              d2h_inside_q;

  function automatic int ones(input logic [63:0] bits);
    int total = 0;
    for (int i = 0; i < 64; i++) total += int'(bits[i]);
    return total;
  endfunction

  // Count each cycle of the window and report when it closes
  initial begin
    bit window_q;
    window_q = 1'b0;
    forever begin
      @(posedge clk);
      if (window_q && !window) report();
      window_q = window;
      if (window) count_cycle();
    end
  end

  task automatic count_cycle();
    begin
      counts[CYCLES]++;
      if (tb_top.bus.cpl_req_valid && tb_top.bus.cpl_req_ready) counts[CPL_REQ]++;
      if (tb_top.bus.cpl_req_valid && !tb_top.bus.cpl_req_ready) counts[CPL_REQ_STALL]++;

      // D2H stream into the write mover
      if (tb_top.bus.d2h_tvalid) counts[D2H_VALID]++;
      if (tb_top.bus.d2h_tvalid && tb_top.bus.d2h_tready) counts[D2H_BEAT]++;
      if (tb_top.bus.d2h_tvalid && !tb_top.bus.d2h_tready) counts[D2H_STALL]++;
      if (tb_top.bus.d2h_tvalid && tb_top.bus.d2h_tready && tb_top.bus.d2h_tlast)
        counts[D2H_PACKET]++;

      // Host write channels
      if (tb_top.bus.m_axi_wvalid && tb_top.bus.m_axi_wready) counts[HOST_W_BEAT]++;
      if (tb_top.bus.m_axi_wvalid && !tb_top.bus.m_axi_wready) counts[HOST_W_STALL]++;
      if (!tb_top.bus.m_axi_wvalid) counts[HOST_W_IDLE]++;
      if (tb_top.bus.m_axi_awvalid && tb_top.bus.m_axi_awready) counts[HOST_AW]++;
      if (tb_top.bus.m_axi_awvalid && !tb_top.bus.m_axi_awready) counts[HOST_AW_STALL]++;

      // Write mover outputs
      if (tb_top.dut.u_nvme.wr_hport_w_valid && tb_top.dut.u_nvme.hport_wr_w_ready)
        counts[WR_W_BEAT]++;
      if (tb_top.dut.u_nvme.wr_hport_aw_valid && tb_top.dut.u_nvme.hport_wr_aw_ready) begin
        counts[WR_AW]++;
        if (int'(tb_top.dut.u_nvme.wr_hport_aw.len) == FULL_LEN) counts[WR_AW_FULL]++;
      end
      if (tb_top.dut.u_nvme.wr_hport_aw_valid && !tb_top.dut.u_nvme.hport_wr_aw_ready)
        counts[WR_AW_STALL]++;

      // Descriptor queue head and write IDs
      if (tb_top.dut.u_nvme.u_wr_mover.desc_out_valid &&
          !tb_top.dut.u_nvme.u_wr_mover.desc_out_ready) begin
        counts[DESC_WAIT]++;
        if (!tb_top.dut.u_nvme.u_wr_mover.wq_in_ready) counts[DESC_WAIT_QUEUE]++;
        else if (!tb_top.dut.u_nvme.u_wr_mover.aw_in_ready) counts[DESC_WAIT_AW]++;
        else counts[DESC_WAIT_ID]++;
      end
      counts[IDS_BUSY_SUM] += longint'(ones(64'(tb_top.dut.u_nvme.u_wr_mover.id_busy)));
      if (!tb_top.dut.u_nvme.u_wr_mover.id_available) counts[IDS_ALL_BUSY]++;

      // Walker port of the write mover
      if (tb_top.dut.u_nvme.wr_walk_req_valid && tb_top.dut.u_nvme.walk_wr_req_ready) begin
        counts[WALK_REQ]++;
        if (int'(tb_top.dut.u_nvme.wr_walk_req.max_bytes) == CHUNK_BYTES) counts[WALK_REQ_FULL]++;
        else if (tb_top.dut.u_nvme.wr_walk_req.max_bytes == '0) counts[WALK_REQ_PROBE]++;
        else counts[WALK_REQ_PART]++;
      end
      if (tb_top.dut.u_nvme.wr_walk_req_valid && !tb_top.dut.u_nvme.walk_wr_req_ready)
        counts[WALK_REQ_STALL]++;
      if (tb_top.dut.u_nvme.walk_wr_rsp_valid) counts[WALK_RSP]++;
      counts[WALK_OWED_SUM] += longint'(tb_top.dut.u_nvme.u_wr_mover.u_req.walk_owed);
      if (tb_top.dut.u_nvme.u_wr_mover.walk_wait) counts[WALK_WAIT]++;

      // Input beat held in the context table, by reason
      if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.in_valid &&
          !tb_top.dut.u_nvme.u_wr_mover.u_ctx.in_take) begin
        counts[IN_WAIT]++;
        if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.in_hit) counts[IN_WAIT_ROOM]++;
        else if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.evict_due) counts[IN_WAIT_EVICT_DUE]++;
        else counts[IN_WAIT_NEW]++;
      end
      if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.evict_due) begin
        counts[EVICT_DUE]++;
        if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.busy_q) counts[EVICT_DUE_BUSY]++;
        if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.ctx_walking != '0) counts[EVICT_DUE_WALKING]++;
      end
      if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.evict) counts[EVICT]++;

      // D2H beats held while an eviction was due, and new packets right after their release
      if (d2h_released_q && tb_top.bus.d2h_tvalid && !d2h_inside_q) counts[EVICT_NEXT_PACKET]++;
      d2h_released_q = d2h_evict_hold_q && tb_top.bus.d2h_tvalid && tb_top.bus.d2h_tready;
      if (d2h_released_q) counts[EVICT_RELEASE]++;
      if (tb_top.bus.d2h_tvalid && tb_top.bus.d2h_tready) begin
        d2h_evict_hold_q = 1'b0;
        d2h_inside_q = !tb_top.bus.d2h_tlast;
      end
      if (tb_top.bus.d2h_tvalid && !tb_top.bus.d2h_tready &&
          tb_top.dut.u_nvme.u_wr_mover.u_ctx.evict_due)
        d2h_evict_hold_q = 1'b1;

      // Walker traffic inside each wait for an eviction
      if (tb_top.dut.u_nvme.u_wr_mover.u_ctx.evict_due) begin
        if (!due_q) begin
          counts[EVICT_WAITS]++;
          wait_length = 0;
        end
        wait_length++;
        if (tb_top.dut.u_nvme.wr_walk_req_valid && tb_top.dut.u_nvme.walk_wr_req_ready)
          counts[EVICT_WAIT_REQ]++;
        if (tb_top.dut.u_nvme.walk_wr_rsp_valid) begin
          counts[EVICT_WAIT_RSP]++;
          if (tb_top.dut.u_nvme.u_wr_mover.rsp_keep) counts[EVICT_WAIT_HELD]++;
        end
      end else if (due_q) begin
        if (wait_length >= 16) counts[EVICT_WAIT_LONG]++;
        if (wait_length > counts[EVICT_WAIT_MAX]) counts[EVICT_WAIT_MAX] = wait_length;
      end
      due_q = tb_top.dut.u_nvme.u_wr_mover.u_ctx.evict_due;
      counts[CTX_OPEN_SUM] += longint'(ones(64'(tb_top.dut.u_nvme.u_wr_mover.u_ctx.ctx_valid)));

      // Drains from the completion engine
      if (tb_top.dut.u_nvme.cpl_wr_drain_valid && tb_top.dut.u_nvme.wr_cpl_drain_ready)
        counts[DRAIN]++;
      if (tb_top.dut.u_nvme.cpl_wr_drain_valid && !tb_top.dut.u_nvme.wr_cpl_drain_ready)
        counts[DRAIN_STALL]++;
      if (tb_top.dut.u_nvme.wr_cpl_drain_done_valid) counts[DRAIN_DONE]++;
    end
  endtask

  task automatic report();
    real cycles = real'(counts[CYCLES]);
    $display("probe: window of %0d cycles", counts[CYCLES]);
    $display("probe: back-end completions %0d (%0.4f a cycle), stalled %0.1f %%",
             counts[CPL_REQ], real'(counts[CPL_REQ]) / cycles,
             100.0 * real'(counts[CPL_REQ_STALL]) / cycles);
    $display("probe: D2H valid %0.1f %%, beats %0d (%0.1f %%), valid without ready %0.1f %%, %0d packets",
             100.0 * real'(counts[D2H_VALID]) / cycles, counts[D2H_BEAT],
             100.0 * real'(counts[D2H_BEAT]) / cycles,
             100.0 * real'(counts[D2H_STALL]) / cycles, counts[D2H_PACKET]);
    $display("probe: host W busy %0.1f %% (%0d beats), W valid without ready %0.1f %%, W idle %0.1f %%",
             100.0 * real'(counts[HOST_W_BEAT]) / cycles, counts[HOST_W_BEAT],
             100.0 * real'(counts[HOST_W_STALL]) / cycles,
             100.0 * real'(counts[HOST_W_IDLE]) / cycles);
    $display("probe: host AW %0d, AW valid without ready %0.1f %%",
             counts[HOST_AW], 100.0 * real'(counts[HOST_AW_STALL]) / cycles);
    $display("probe: write mover W beats %0d, writes %0d, full bursts %0d, AW valid without ready %0.1f %%",
             counts[WR_W_BEAT], counts[WR_AW], counts[WR_AW_FULL],
             100.0 * real'(counts[WR_AW_STALL]) / cycles);
    $display("probe: descriptor head waiting %0.1f %% (W queue %0.1f %%, AW %0.1f %%, write ID %0.1f %%)",
             100.0 * real'(counts[DESC_WAIT]) / cycles,
             100.0 * real'(counts[DESC_WAIT_QUEUE]) / cycles,
             100.0 * real'(counts[DESC_WAIT_AW]) / cycles,
             100.0 * real'(counts[DESC_WAIT_ID]) / cycles);
    $display("probe: write IDs busy %0.2f of %0d on average, all busy %0.1f %%",
             real'(counts[IDS_BUSY_SUM]) / cycles, WR_IDS,
             100.0 * real'(counts[IDS_ALL_BUSY]) / cycles);
    $display("probe: walker requests %0d (%0.4f a cycle: %0d full, %0d part, %0d zero-byte), answers %0d, request valid without ready %0.1f %%",
             counts[WALK_REQ], real'(counts[WALK_REQ]) / cycles, counts[WALK_REQ_FULL],
             counts[WALK_REQ_PART], counts[WALK_REQ_PROBE], counts[WALK_RSP],
             100.0 * real'(counts[WALK_REQ_STALL]) / cycles);
    $display("probe: walker answers owed %0.2f on average, some owed %0.1f %%, mean wait %0.1f cycles",
             real'(counts[WALK_OWED_SUM]) / cycles,
             100.0 * real'(counts[WALK_WAIT]) / cycles,
             counts[WALK_RSP] == 0 ? 0.0 : real'(counts[WALK_OWED_SUM]) / real'(counts[WALK_RSP]));
    $display("probe: input beat held %0.1f %% (ring full %0.1f %%, every context open %0.1f %%, new tag otherwise %0.1f %%)",
             100.0 * real'(counts[IN_WAIT]) / cycles,
             100.0 * real'(counts[IN_WAIT_ROOM]) / cycles,
             100.0 * real'(counts[IN_WAIT_EVICT_DUE]) / cycles,
             100.0 * real'(counts[IN_WAIT_NEW]) / cycles);
    $display("probe: eviction due %0.1f %% (busy %0.1f %%, walking %0.1f %%), %0d evictions, %0.1f cycles due per eviction",
             100.0 * real'(counts[EVICT_DUE]) / cycles,
             100.0 * real'(counts[EVICT_DUE_BUSY]) / cycles,
             100.0 * real'(counts[EVICT_DUE_WALKING]) / cycles, counts[EVICT],
             counts[EVICT] == 0 ? 0.0 : real'(counts[EVICT_DUE]) / real'(counts[EVICT]));
    $display("probe: %0d waits for an eviction, with %0.2f walker requests and %0.2f answers (%0.2f held) each, %0d of 16 cycles or more, longest %0d",
             counts[EVICT_WAITS],
             real'(counts[EVICT_WAIT_REQ]) / real'(counts[EVICT_WAITS] + 64'(counts[EVICT_WAITS] == 0)),
             real'(counts[EVICT_WAIT_RSP]) / real'(counts[EVICT_WAITS] + 64'(counts[EVICT_WAITS] == 0)),
             real'(counts[EVICT_WAIT_HELD]) / real'(counts[EVICT_WAITS] + 64'(counts[EVICT_WAITS] == 0)),
             counts[EVICT_WAIT_LONG], counts[EVICT_WAIT_MAX]);
    $display("probe: %0d D2H beats taken after waiting for an eviction, %0d of them followed by a new packet in the next cycle",
             counts[EVICT_RELEASE], counts[EVICT_NEXT_PACKET]);
    $display("probe: open contexts %0.2f of %0d on average", real'(counts[CTX_OPEN_SUM]) / cycles,
             CONTEXTS);
    $display("probe: drains %0d, drain valid without ready %0.1f %%, drains done %0d",
             counts[DRAIN], 100.0 * real'(counts[DRAIN_STALL]) / cycles, counts[DRAIN_DONE]);
  endtask

endmodule

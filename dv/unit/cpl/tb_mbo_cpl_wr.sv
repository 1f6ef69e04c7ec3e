// Write mover and completion engine bench

module tb_mbo_cpl_wr
  import mbo_pkg::*;
  import tb_mbo_delay_pkg::*;
#(
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    parameter int NUM_TAGS     = num_tags_of(PF_FUNCS)
);
  localparam int NUM_TAGS_PF = num_tags_of(PF_FUNCS);

  localparam int CLOCK_HALF_PS = 870;
  localparam int WALK_LATENCY = 4;
  localparam int TABLE_LATENCY = 2;
  localparam int TABLE_JITTER = 6;
  localparam int QCTX_LATENCY = 3;
  localparam int CLOSE_LATENCY = 3;
  localparam int NUM_FUNCS = PF_FUNCS;
  localparam int CONTEXTS = mbo_wr_pkg::WR_CONTEXTS;
  localparam int MAX_PACKET_BEATS = 16;
  localparam int TIMEOUT_CYCLES = 200000;
  localparam int IDLE_MARGIN = 16;
  localparam int SQ_DATA = 1;
  localparam int SQ_OTHER = 2;
  localparam int SQ_SMALL = 3;

  `include "dv/unit/common/tb_mbo_clock.svh"

  // ------------------------------------------------------------------
  // Ports
  // ------------------------------------------------------------------

  `include "dv/unit/common/tb_mbo_qctx_cpl_wires.svh"
  `include "dv/unit/common/tb_mbo_wr_cpl_wires.svh"
  `include "dv/unit/common/tb_mbo_wr_mover_dut.svh"
  `include "dv/unit/common/tb_mbo_cpl_dut.svh"

  // Tie off the ports that no stand-in drives
  assign err_wr_ready              = 1'b1;
  assign qctx_cpl_cq_deleted_valid = 1'b0;
  assign qctx_cpl_cq_deleted_gq    = '0;
  assign err_cpl_ready             = 1'b1;

  // Take every write mover record a cycle after it is offered
  always_ff @(posedge clk) begin
    err_wr_taken_valid <= rst_n && wr_err_valid;
    err_wr_taken       <= wr_err_record;
  end

  // ------------------------------------------------------------------
  // Bench state
  // ------------------------------------------------------------------

  typedef struct {
    int         due;
    logic [5:0] id;
    logic [1:0] resp;
    int         tag;
  } b_pending_t;

  typedef struct {
    logic [5:0] id;
    longint     addr;
    int         beats;
    int         tag;
  } aw_rec_t;

  typedef struct {
    int           not_before;
    mbo_cpl_req_t req;
  } cpl_pending_t;

  typedef struct {
    int tag;
    int length;
    int beats;
    int next_beat;
    int packet_left;
  } d2h_cmd_t;

  int                  cycle;
  int                  errors;
  int                  expected_frees;
  int                  data_writes;
  int                  aw_bp_pct;
  int                  w_bp_pct;
  int                  b_min;
  int                  b_max;

  // Walker contexts
  bit                  walk_valid      [NUM_TAGS_PF];
  longint              walk_prp1       [NUM_TAGS_PF];
  longint              walk_prp2       [NUM_TAGS_PF];
  int                  walk_length     [NUM_TAGS_PF];
  int                  walk_page       [NUM_TAGS_PF];
  int                  walk_cursor     [NUM_TAGS_PF];

  // Command table
  int                  table_state     [NUM_TAGS_PF];
  int                  claim_due       [NUM_TAGS_PF];
  bit                  idle_check;
  mbo_cmd_ent_t        table_entry     [NUM_TAGS_PF];
  int                  frees;

  // Queue contexts
  int                  sq_head_value   [int];
  int                  sq_bound_cq     [int];
  longint              cq_base         [int];
  int                  cq_size         [int];
  int                  cq_tail         [int];
  int                  cq_head         [int];
  bit                  cq_phase        [int];
  bit                  slot_phase      [longint];

  // Host memory
  byte unsigned        expect_byte     [longint];
  int                  byte_owner      [longint];
  bit                  byte_written    [longint];
  longint              error_lo        [          $];
  longint              error_hi        [          $];
  aw_rec_t             wr_aw_queue     [          $];
  aw_rec_t             cpl_aw_queue    [          $];
  int                  wr_beat;
  b_pending_t          wr_b_queue      [          $];
  b_pending_t          cpl_b_queue     [          $];
  int                  data_outstanding[NUM_TAGS_PF];
  int                  data_written    [NUM_TAGS_PF];
  int                  data_expected   [NUM_TAGS_PF];
  bit                  data_error_cmd  [NUM_TAGS_PF];

  // D2H and completions
  d2h_cmd_t            d2h_active      [          $];
  int                  d2h_current;
  cpl_pending_t        cpl_queue       [          $];

  // Expected CQEs
  bit                  cqe_expected    [NUM_TAGS_PF];
  logic         [14:0] cqe_status      [NUM_TAGS_PF];
  logic         [14:0] req_status      [NUM_TAGS_PF];
  logic         [31:0] cqe_dw0         [NUM_TAGS_PF];
  logic         [31:0] cqe_dw1         [NUM_TAGS_PF];
  int                  cqe_gq          [NUM_TAGS_PF];
  int                  cqe_seen;
  int                  cqe_order       [int]         [$];
  int                  intr_seen;
  mbo_err_rec_t        err_log         [          $];

  function automatic void fail(string message);
    errors++;
    $fatal(1, "FAIL tb_mbo_cpl_wr: cycle %0d: %s", cycle, message);
  endfunction

  function automatic byte unsigned stream_byte(int tag, int offset);
    return 8'(tag * 37) ^ 8'(offset * 13) ^ 8'(offset >> 8);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int cid_of(int tag);
    return tag ^ 32'h5A00;
  endfunction

  // Tags index the bench arrays directly, so their upper bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic longint host_addr(int tag, int offset);
    /* verilator lint_on UNUSEDSIGNAL */
    int first_bytes;
    int second_offset;
    first_bytes = walk_page[tag] - int'(walk_prp1[tag] % longint'(walk_page[tag]));
    if (offset < first_bytes) begin
      return walk_prp1[tag] + longint'(offset);
    end
    second_offset = offset - first_bytes;
    return walk_prp2[tag] + longint'(second_offset);
  endfunction

  // ------------------------------------------------------------------
  // Stand-ins, all evaluated on the clock edge in a fixed order
  // ------------------------------------------------------------------

  delay_line #(mbo_chunk_rsp_t)     walk_line = new();
  delay_line #(mbo_cpl_claim_rsp_t) claim_line = new();
  delay_line #(mbo_tag_t)           close_line = new();
  delay_line #(mbo_head_rsp_t)      head_line = new();
  delay_line #(mbo_post_rsp_t)      post_line = new();
  delay_line #(int)                 pulse_line = new();

  task automatic model_walker();
    mbo_chunk_rsp_t walk_rsp;
    walk_wr_rsp_valid <= 1'b0;
    if (wr_walk_req_valid && walk_wr_req_ready) begin
      mbo_chunk_rsp_t rsp;
      int tag;
      int left;
      longint addr;
      int length;
      tag = int'(wr_walk_req.tag);
      rsp = '0;
      rsp.tag = wr_walk_req.tag;
      left = walk_length[tag] - walk_cursor[tag];
      if (!walk_valid[tag] || left == 0) begin
        rsp.status = CHUNK_CLOSED;
      end else begin
        addr   = host_addr(tag, walk_cursor[tag]);
        length = int'(wr_walk_req.max_bytes);
        if (left < length) length = left;
        if (walk_page[tag] - int'(addr % longint'(walk_page[tag])) < length) begin
          length = walk_page[tag] - int'(addr % longint'(walk_page[tag]));
        end
        if (512 - int'(addr % 64'd512) < length) length = 512 - int'(addr % 64'd512);
        walk_cursor[tag] += length;
        rsp.addr   = addr;
        rsp.length = CHUNK_W'(length);
        rsp.last   = walk_cursor[tag] == walk_length[tag];
        rsp.status = CHUNK_OK;
      end
      walk_line.push(cycle + WALK_LATENCY, rsp);
    end
    if (walk_line.pop(cycle, walk_rsp)) begin
      walk_wr_rsp_valid <= 1'b1;
      walk_wr_rsp       <= walk_rsp;
    end
    if (cpl_walk_close_valid) begin
      walk_valid[cpl_walk_close.tag] = 1'b0;
    end
    walk_wr_req_ready <= chance(80);
  endtask

  task automatic model_table();
    mbo_cpl_claim_rsp_t claim_rsp;
    mbo_tag_t done;
    parse_cpl_claim_rsp_valid <= 1'b0;
    rd_cpl_close_done_valid   <= 1'b0;
    if (cpl_parse_claim_valid && parse_cpl_claim_ready) begin
      mbo_cpl_claim_rsp_t rsp;
      // Tags index the bench arrays directly, so their upper bits are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      int tag;
      /* verilator lint_on UNUSEDSIGNAL */
      tag            = int'(cpl_parse_claim_tag);
      claim_due[tag] = cycle + TABLE_LATENCY + int'($urandom_range(TABLE_JITTER));
      rsp.owned      = table_state[tag] == 1;
      rsp.stale      = 1'b0;
      rsp.entry      = table_entry[tag];
      if (table_state[tag] == 1) table_state[tag] = 2;
      claim_line.push(claim_due[tag], rsp);
    end
    if (claim_line.pop(cycle, claim_rsp)) begin
      parse_cpl_claim_rsp_valid <= 1'b1;
      parse_cpl_claim_rsp       <= claim_rsp;
    end
    if (cpl_parse_free_valid && parse_cpl_free_ready) begin
      int tag;
      tag = int'(cpl_parse_free_tag);
      if (table_state[tag] != 2) fail($sformatf("free of tag %0d not in completion", tag));
      if (!cpl_arb_tag_free_valid || cpl_arb_tag_free.tag != cpl_parse_free_tag) begin
        fail($sformatf("pool free missing for tag %0d", tag));
      end
      table_state[tag] = 0;
      frees++;
    end
    if (cpl_rd_close_valid) close_line.push(cycle + CLOSE_LATENCY, cpl_rd_close);
    if (close_line.pop(cycle, done)) begin
      rd_cpl_close_done_valid <= 1'b1;
      rd_cpl_close_done       <= done;
    end
    parse_cpl_claim_ready <= chance(90);
    parse_cpl_free_ready  <= chance(90);
  endtask

  task automatic model_qctx();
    mbo_head_rsp_t head_rsp;
    mbo_post_rsp_t post_rsp;
    int pulse_gq;
    qctx_cpl_head_rsp_valid <= 1'b0;
    qctx_cpl_post_rsp_valid <= 1'b0;
    qctx_cpl_cq_head_valid  <= 1'b0;
    if (cpl_qctx_head_valid && qctx_cpl_head_ready) begin
      mbo_head_rsp_t rsp;
      int gq;
      gq = int'(cpl_qctx_head_gq);
      rsp.valid = sq_bound_cq.exists(gq);
      rsp.head = sq_head_value.exists(gq) ? QPTR_W'(sq_head_value[gq]) : '0;
      rsp.cq_gq = sq_bound_cq.exists(gq) ? GQ_W'(sq_bound_cq[gq]) : '0;
      head_line.push(cycle + QCTX_LATENCY, rsp);
    end
    if (cpl_qctx_post_valid && qctx_cpl_post_ready) begin
      mbo_post_rsp_t rsp;
      int c;
      c   = int'(cpl_qctx_post_gq);
      rsp = '0;
      if (!cq_size.exists(c)) begin
        rsp.valid = 1'b0;
      end else if ((cq_tail[c] + 1) % cq_size[c] == cq_head[c]) begin
        rsp.valid = 1'b1;
        rsp.full  = 1'b1;
      end else begin
        rsp.valid  = 1'b1;
        rsp.addr   = cq_base[c] + 16 * cq_tail[c];
        rsp.phase  = cq_phase[c];
        rsp.vector = VEC_W'(c);
        rsp.ien    = 1'b1;
        slot_phase[cq_base[c] + 16 * cq_tail[c]] = cq_phase[c];
        cq_tail[c] = (cq_tail[c] + 1) % cq_size[c];
        if (cq_tail[c] == 0) cq_phase[c] = !cq_phase[c];
      end
      post_line.push(cycle + QCTX_LATENCY, rsp);
    end
    if (head_line.pop(cycle, head_rsp)) begin
      qctx_cpl_head_rsp_valid <= 1'b1;
      qctx_cpl_head_rsp       <= head_rsp;
    end
    if (post_line.pop(cycle, post_rsp)) begin
      qctx_cpl_post_rsp_valid <= 1'b1;
      qctx_cpl_post_rsp       <= post_rsp;
    end
    if (pulse_line.pop(cycle, pulse_gq)) begin
      qctx_cpl_cq_head_valid <= 1'b1;
      qctx_cpl_cq_head_gq    <= GQ_W'(pulse_gq);
    end
    qctx_cpl_head_ready <= chance(90);
    qctx_cpl_post_ready <= chance(90);
  endtask

  // Commit the strobed bytes of a data beat
  task automatic commit_data_beat(aw_rec_t aw, int beat, logic [HDATA_W-1:0] data,
                                  logic [HSTRB_W-1:0] strb);
    longint line;
    line = (aw.addr & ~longint'(31)) + longint'(32 * beat);
    for (int lane = 0; lane < 32; lane++) begin
      if (strb[lane]) begin
        longint addr;
        addr = line + longint'(lane);
        if (!expect_byte.exists(addr)) begin
          fail($sformatf("write to %h outside every PRP range", addr));
        end else if (byte_written.exists(addr)) begin
          fail($sformatf("byte %h written twice", addr));
        end else begin
          byte_written[addr] = 1'b1;
          data_written[byte_owner[addr]]++;
          if (data[8*lane+:8] != expect_byte[addr]) begin
            fail($sformatf("byte %h is %h, expected %h", addr, data[8*lane+:8], expect_byte[addr]));
          end
        end
      end
    end
  endtask

  // Decode a CQE and check it against the expected completion
  task automatic commit_cqe(aw_rec_t aw, mbo_w_t w);
    logic [127:0] entry;
    logic [31:0] dw2;
    logic [31:0] dw3;
    int cid;
    int tag;
    if (aw.addr[4]) begin
      entry = w.data[255:128];
      if (w.strb != 32'hFFFF_0000) fail("CQE strobes do not match the upper half");
    end else begin
      entry = w.data[127:0];
      if (w.strb != 32'h0000_FFFF) fail("CQE strobes do not match the lower half");
    end
    if (!w.last) fail("CQE beat without WLAST");
    dw2 = entry[95:64];
    dw3 = entry[127:96];
    cid = int'(dw3[15:0]);
    tag = cid ^ 32'h5A00;
    cqe_seen++;
    if (tag < 0 || tag >= NUM_TAGS_PF || !cqe_expected[tag]) begin
      fail($sformatf("unexpected CQE with CID %h", cid));
      return;
    end
    cqe_expected[tag] = 1'b0;
    if (!slot_phase.exists(aw.addr)) fail($sformatf("CQE at %h was never posted", aw.addr));
    else if (dw3[16] != slot_phase[aw.addr]) fail($sformatf("CQE phase wrong for tag %0d", tag));
    if (entry[31:0] != cqe_dw0[tag] || entry[63:32] != cqe_dw1[tag]) begin
      fail($sformatf("CQE DW0/DW1 wrong for tag %0d", tag));
    end
    if (dw2 != {16'(table_entry[tag].qid), 16'(sq_head_value[cqe_gq[tag]])}) begin
      fail($sformatf("CQE DW2 %h wrong for tag %0d", dw2, tag));
    end
    if (dw3[31:17] != cqe_status[tag]) begin
      fail($sformatf("CQE status %h, expected %h for tag %0d", dw3[31:17], cqe_status[tag], tag));
    end
    if (data_outstanding[tag] != 0) begin
      fail($sformatf(
           "CQE for tag %0d with %0d data writes unacknowledged", tag, data_outstanding[tag]));
    end
    if (!data_error_cmd[tag] && data_written[tag] != data_expected[tag]) begin
      fail($sformatf(
           "CQE for tag %0d after %0d of %0d bytes", tag, data_written[tag], data_expected[tag]));
    end
    cqe_order[sq_bound_cq[cqe_gq[tag]]].push_back(tag);
  endtask

  function automatic bit hits_error(longint addr, int beats);
    longint last;
    last = (addr & ~longint'(31)) + longint'(32 * beats);
    foreach (error_lo[i]) begin
      if (addr < error_hi[i] && last > error_lo[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_memory();
    hport_wr_b_valid  <= 1'b0;
    hport_cpl_b_valid <= 1'b0;

    // Data port
    if (wr_hport_aw_valid && hport_wr_aw_ready) begin
      aw_rec_t aw;
      aw.id    = wr_hport_aw.id;
      aw.addr  = wr_hport_aw.addr;
      aw.beats = int'(wr_hport_aw.len) + 1;
      aw.tag   = byte_owner.exists(aw.addr) ? byte_owner[aw.addr] : 0;
      data_outstanding[aw.tag]++;
      data_writes++;
      wr_aw_queue.push_back(aw);
    end
    if (wr_hport_w_valid && hport_wr_w_ready) begin
      aw_rec_t aw;
      aw = wr_aw_queue[0];
      commit_data_beat(aw, wr_beat, wr_hport_w.data, wr_hport_w.strb);
      if (wr_hport_aw_valid && wr_hport_aw.fn != '0) fail("write for a function other than 0");
      if (wr_hport_w.last != (wr_beat == aw.beats - 1)) fail("data WLAST misplaced");
      wr_beat++;
      if (wr_beat == aw.beats) begin
        wr_b_queue.push_back('{due: cycle + b_min + ($urandom % (b_max - b_min + 1)), id: aw.id,
                             resp: hits_error(aw.addr, aw.beats) ? RESP_SLVERR : RESP_OKAY,
                             tag: aw.tag});
        wr_beat = 0;
        void'(wr_aw_queue.pop_front());
      end
    end
    foreach (wr_b_queue[i]) begin
      if (wr_b_queue[i].due <= cycle) begin
        hport_wr_b_valid <= 1'b1;
        hport_wr_b       <= '{id: wr_b_queue[i].id, resp: wr_b_queue[i].resp};
        data_outstanding[wr_b_queue[i].tag]--;
        wr_b_queue.delete(i);
        break;
      end
    end

    // CQE port
    if (cpl_hport_aw_valid && hport_cpl_aw_ready) begin
      cpl_aw_queue.push_back('{id: cpl_hport_aw.id, addr: cpl_hport_aw.addr,
                             beats: int'(cpl_hport_aw.len) + 1, tag: 0});
    end
    if (cpl_hport_w_valid && hport_cpl_w_ready) begin
      aw_rec_t aw;
      aw = cpl_aw_queue.pop_front();
      commit_cqe(aw, cpl_hport_w);
      cpl_b_queue.push_back('{due: cycle + b_min + ($urandom % (b_max - b_min + 1)), id: aw.id,
                            resp: RESP_OKAY, tag: 0});
    end
    foreach (cpl_b_queue[i]) begin
      if (cpl_b_queue[i].due <= cycle) begin
        hport_cpl_b_valid <= 1'b1;
        hport_cpl_b       <= '{id: cpl_b_queue[i].id, resp: cpl_b_queue[i].resp};
        cpl_b_queue.delete(i);
        break;
      end
    end

    // W waits for its AW, as at the host port
    hport_wr_aw_ready  <= !chance(aw_bp_pct);
    hport_wr_w_ready   <= !chance(w_bp_pct) && wr_aw_queue.size() != 0;
    hport_cpl_aw_ready <= !chance(aw_bp_pct);
    hport_cpl_w_ready  <= !chance(w_bp_pct) && cpl_aw_queue.size() != 0;
  endtask

  // Drive D2H beats, switching commands only at packet ends
  task automatic model_d2h();
    if (d2h_tvalid && d2h_tready) begin
      d2h_active[d2h_current].next_beat++;
      d2h_active[d2h_current].packet_left--;
      if (d2h_active[d2h_current].next_beat == d2h_active[d2h_current].beats) begin
        cpl_queue.push_back('{not_before: cycle,
                            req: '{
                                tag: TAG_W'(d2h_active[d2h_current].tag),
                                status: req_status[d2h_active[d2h_current].tag],
                                dw0: cqe_dw0[d2h_active[d2h_current].tag],
                                dw1: cqe_dw1[d2h_active[d2h_current].tag]
                            }
                            });
        d2h_active.delete(d2h_current);
        d2h_current = -1;
      end else if (d2h_active[d2h_current].packet_left == 0) begin
        d2h_current = -1;
      end
    end
    if (d2h_tvalid && !d2h_tready) begin
      return;
    end
    d2h_tvalid <= 1'b0;
    if (d2h_current < 0 && d2h_active.size() != 0 && chance(85)) begin
      d2h_current = $urandom % d2h_active.size();
      d2h_active[d2h_current].packet_left = 1 + ($urandom % MAX_PACKET_BEATS);
    end
    if (d2h_current >= 0 && chance(90)) begin
      d2h_cmd_t command;
      logic [HDATA_W-1:0] data;
      command = d2h_active[d2h_current];
      for (int lane = 0; lane < 32; lane++) begin
        data[8*lane+:8] = stream_byte(command.tag, 32 * command.next_beat + lane);
      end
      d2h_tvalid <= 1'b1;
      d2h_tdata  <= data;
      d2h_tid    <= TAG_W'(command.tag);
      d2h_tlast  <= command.packet_left == 1 || command.next_beat == command.beats - 1;
    end
  endtask

  task automatic model_completions();
    if (cpl_req_valid && cpl_req_ready) begin
      void'(cpl_queue.pop_front());
    end else if (cpl_req_valid) begin
      return;
    end
    cpl_req_valid <= 1'b0;
    if (cpl_queue.size() != 0 && cpl_queue[0].not_before <= cycle) begin
      cpl_req_valid <= 1'b1;
      cpl_req       <= cpl_queue[0].req;
    end
  endtask

  task automatic model_sinks();
    if (cpl_intr_cqe_valid) begin
      intr_seen++;
      if (cpl_intr_cqe.fn != '0 || !cpl_intr_cqe.ien ||
          cpl_intr_cqe.vector != VEC_W'(cpl_intr_cqe.cq_gq)) begin
        fail("interrupt event fields wrong");
      end
    end
    if (!cpl_walk_derr_ready || !cpl_rd_derr_ready) fail("data error inputs not ready");
    if (cpl_arb_tag_free_valid && cpl_arb_tag_free.fn != '0) fail("pool free for another function");
    if (cpl_hport_aw_valid && cpl_hport_aw.fn != '0) fail("CQE write for another function");
    if (cpl_err_valid) err_log.push_back(cpl_err_record);
    if (wr_err_valid) err_log.push_back(wr_err_record);
  endtask

  // Check that a claimed completion keeps its function busy until its tag is freed
  // Only CQs with room are used while the check is on, because a parked completion does not count.
  // The claim reply can wait in the engine's input queue, so the check starts IDLE_MARGIN cycles
  // after the reply.
  task automatic check_busy();
    if (!idle_check) return;
    foreach (table_state[t]) begin
      if (table_state[t] == 2 && claim_due[t] + IDLE_MARGIN <= cycle
          && cpl_ctrl_fn_idle[table_entry[t].fn]) begin
        fail($sformatf("function %0d idle while tag %0d is in completion", table_entry[t].fn, t));
        idle_check = 1'b0;
        break;
      end
    end
  endtask

  task automatic reset_outputs();
    d2h_tvalid                <= 1'b0;
    d2h_tdata                 <= '0;
    d2h_tlast                 <= 1'b0;
    d2h_tid                   <= '0;
    walk_wr_req_ready         <= 1'b0;
    walk_wr_rsp_valid         <= 1'b0;
    walk_wr_rsp               <= '0;
    hport_wr_aw_ready         <= 1'b0;
    hport_wr_w_ready          <= 1'b0;
    hport_wr_b_valid          <= 1'b0;
    hport_wr_b                <= '0;
    cpl_req_valid             <= 1'b0;
    cpl_req                   <= '0;
    parse_cpl_claim_ready     <= 1'b0;
    parse_cpl_claim_rsp_valid <= 1'b0;
    parse_cpl_claim_rsp       <= '0;
    parse_cpl_free_ready      <= 1'b0;
    rd_cpl_close_done_valid   <= 1'b0;
    rd_cpl_close_done         <= '0;
    qctx_cpl_head_ready       <= 1'b0;
    qctx_cpl_head_rsp_valid   <= 1'b0;
    qctx_cpl_head_rsp         <= '0;
    qctx_cpl_post_ready       <= 1'b0;
    qctx_cpl_post_rsp_valid   <= 1'b0;
    qctx_cpl_post_rsp         <= '0;
    qctx_cpl_cq_head_valid    <= 1'b0;
    qctx_cpl_cq_head_gq       <= '0;
    hport_cpl_aw_ready        <= 1'b0;
    hport_cpl_w_ready         <= 1'b0;
    hport_cpl_b_valid         <= 1'b0;
    hport_cpl_b               <= '0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_outputs();
    end else begin
      // The cycle count is bench state read by the tasks below in the same edge.
      /* verilator lint_off BLKSEQ */
      cycle++;
      /* verilator lint_on BLKSEQ */
      model_walker();
      model_table();
      model_qctx();
      model_memory();
      model_d2h();
      model_completions();
      model_sinks();
      check_busy();
    end
  end

  // ------------------------------------------------------------------
  // Test steps
  // ------------------------------------------------------------------

  // Register a D2H command with every stand-in and queue its data
  task automatic start_d2h(int tag, int gq, longint prp1, longint prp2, int length, int page,
                           logic [14:0] status, logic [14:0] expect_status);
    walk_valid[tag] = 1'b1;
    walk_prp1[tag] = prp1;
    walk_prp2[tag] = prp2;
    walk_length[tag] = length;
    walk_page[tag] = page;
    walk_cursor[tag] = 0;
    table_state[tag] = 1;
    table_entry[tag] = '{
        fn: '0,
        epoch: '0,
        gq: GQ_W'(gq),
        qid: QID_W'(gq),
        cid: 16'(cid_of(tag)),
        cq_gq: GQ_W'(sq_bound_cq[gq]),
        cq_gen: '0,
        opcode: 8'h02,
        dir: DIR_D2H,
        length: LEN_W'(length)
    };
    data_expected[tag] = length;
    data_written[tag] = 0;
    data_outstanding[tag] = 0;
    for (int offset = 0; offset < length; offset++) begin
      longint addr;
      addr = host_addr(tag, offset);
      if (expect_byte.exists(addr)) fail($sformatf("bench PRP ranges overlap at %h", addr));
      expect_byte[addr] = stream_byte(tag, offset);
      byte_owner[addr]  = tag;
    end
    cqe_expected[tag] = 1'b1;
    cqe_status[tag]   = expect_status;
    req_status[tag]   = status;
    cqe_dw0[tag]      = $urandom;
    cqe_dw1[tag]      = $urandom;
    cqe_gq[tag]       = gq;
    d2h_active.push_back('{tag: tag, length: length, beats: (length + 31) / 32, next_beat: 0,
                         packet_left: 0});
  endtask

  // Queue a completion without data
  task automatic start_plain(int tag, int gq, logic [14:0] status);
    table_state[tag] = 1;
    table_entry[tag] = '{
        fn: '0,
        epoch: '0,
        gq: GQ_W'(gq),
        qid: QID_W'(gq),
        cid: 16'(cid_of(tag)),
        cq_gq: GQ_W'(sq_bound_cq[gq]),
        cq_gen: '0,
        opcode: 8'h00,
        dir: DIR_NONE,
        length: '0
    };
    data_expected[tag] = 0;
    data_written[tag] = 0;
    data_outstanding[tag] = 0;
    cqe_expected[tag] = 1'b1;
    cqe_status[tag] = status;
    cqe_dw0[tag] = $urandom;
    cqe_dw1[tag] = $urandom;
    cqe_gq[tag] = gq;
    cpl_queue.push_back(
        '{not_before: cycle,
        req: '{tag: TAG_W'(tag), status: status, dw0: cqe_dw0[tag], dw1: cqe_dw1[tag]}});
  endtask

  task automatic wait_quiet(string step);
    int start;
    start = cycle;
    forever begin
      bit pending;
      @(negedge clk);
      pending = d2h_active.size() != 0 || cpl_queue.size() != 0;
      foreach (cqe_expected[t]) pending |= cqe_expected[t];
      if (!pending && frees == expected_frees) break;
      if (cycle - start > TIMEOUT_CYCLES) begin
        fail($sformatf("%s timed out", step));
        $fatal(1, "FAIL tb_mbo_cpl_wr: %s timed out", step);
      end
    end
  endtask

  task automatic make_cq(int c, longint base, int size);
    cq_base[c]  = base;
    cq_size[c]  = size;
    cq_tail[c]  = 0;
    cq_head[c]  = 0;
    cq_phase[c] = 1'b1;
  endtask

  task automatic commit_cq_head(int c, int value);
    cq_head[c] = value;
    pulse_line.push(cycle + QCTX_LATENCY, c);
  endtask

  function automatic int count_errors(logic [7:0] code);
    int found;
    found = 0;
    foreach (err_log[i]) if (err_log[i].code == code) found++;
    return found;
  endfunction

  initial begin
    int seed;
    int tag;
    int offsets[3];
    rst_n   = 1'b0;
    offsets = '{0, 4, 508};
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mbo_cpl_wr: seed %0d, %0d I/O queues, %0d tags", seed, IOQ_PER_FUNC, NUM_TAGS);

    cycle             = 0;
    errors            = 0;
    frees             = 0;
    cqe_seen          = 0;
    data_writes       = 0;
    intr_seen         = 0;
    d2h_current       = -1;
    wr_beat           = 0;
    aw_bp_pct         = 0;
    w_bp_pct          = 0;
    b_min             = 100;
    b_max             = 460;
    expected_frees    = 0;
    ctrl_all_fn_state = '0;
    idle_check        = 1'b0;
    foreach (table_state[t]) table_state[t] = 0;


    // Queues: SQ y is bound to CQ y
    for (int q = SQ_DATA; q <= SQ_SMALL; q++) begin
      sq_head_value[q] = 32'h0100 + q;
      sq_bound_cq[q]   = q;
    end
    make_cq(SQ_DATA, 64'h0000_0000_0040_0000, 64);
    make_cq(SQ_OTHER, 64'h0000_0000_0041_0000, 64);
    make_cq(SQ_SMALL, 64'h0000_0000_0042_0000, 4);

    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Step 1: 8 KiB at three PRP1 offsets, two pages each
    idle_check = 1'b1;
    $display("step 1: 8 KiB D2H at PRP1 offsets 0, 4 and 508");
    foreach (offsets[i]) begin
      int page;
      page = (offsets[i] == 0) ? 4096 : 8192;
      start_d2h(10 + i, SQ_DATA,
                64'h0000_0001_0000_0000 + 64'h10_0000 * longint'(i) + longint'(offsets[i]),
                64'h0000_0002_0000_0000 + 64'h10_0000 * longint'(i), 8192, page, '0, '0);
      expected_frees++;
    end
    wait_quiet("step 1");
    $display("step 1: %0d CQEs, %0d data writes, %0d errors", cqe_seen, data_writes, errors);

    // Step 2: back-to-back commands under AW and W backpressure
    $display("step 2: completions right after the last beat, AW/W backpressure");
    aw_bp_pct = 50;
    w_bp_pct  = 40;
    for (int i = 0; i < 12; i++) begin
      int length;
      int offset;
      tag    = 100 + i;
      offset = 4 * ($urandom % 1024);
      length = 4 * (1 + ($urandom % (((4096 - offset) + 4096) / 4)));
      start_d2h(tag, (i % 2 == 0) ? SQ_DATA : SQ_OTHER,
                64'h0000_0003_0000_0000 + 64'h10_0000 * longint'(i) + longint'(offset),
                64'h0000_0004_0000_0000 + 64'h10_0000 * longint'(i), length, 4096, '0, '0);
      expected_frees++;
    end
    wait_quiet("step 2");
    $display("step 2: %0d CQEs, %0d data writes, %0d errors", cqe_seen, data_writes, errors);
    aw_bp_pct  = 10;
    w_bp_pct   = 10;
    idle_check = 1'b0;

    // Step 3: full CQ parks while another CQ keeps completing
    $display("step 3: CQ %0d full, CQ %0d flowing", SQ_SMALL, SQ_OTHER);
    for (int i = 0; i < 7; i++) begin
      start_plain(200 + i, SQ_SMALL, '0);
      expected_frees++;
      repeat (40) @(negedge clk);
      start_plain(300 + i, SQ_OTHER, 15'h0002);
      expected_frees++;
      repeat (40) @(negedge clk);
    end
    repeat (3000) @(negedge clk);
    if (cqe_order[SQ_SMALL].size() != 3) begin
      fail($sformatf(
           "CQ %0d has %0d CQEs before any head commit, expected 3",
           SQ_SMALL,
           cqe_order[SQ_SMALL].size()
           ));
    end
    if (cqe_order[SQ_OTHER].size() < 7) begin
      fail($sformatf(
           "CQ %0d completed only %0d while CQ %0d was full",
           SQ_OTHER,
           cqe_order[SQ_OTHER].size(),
           SQ_SMALL
           ));
    end
    for (int consumed = 1; consumed <= 4; consumed++) begin
      commit_cq_head(SQ_SMALL, consumed % 4);
      repeat (1500) @(negedge clk);
      if (cqe_order[SQ_SMALL].size() != 3 + consumed) begin
        fail($sformatf(
             "after head commit %0d CQ %0d has %0d CQEs",
             consumed,
             SQ_SMALL,
             cqe_order[SQ_SMALL].size()
             ));
      end
    end
    wait_quiet("step 3");
    foreach (cqe_order[SQ_SMALL][i]) begin
      if (cqe_order[SQ_SMALL][i] != 200 + i) begin
        fail($sformatf(
             "CQ %0d entry %0d is tag %0d, expected %0d",
             SQ_SMALL,
             i,
             cqe_order[SQ_SMALL][i],
             200 + i
             ));
      end
    end
    $display("step 3: %0d CQEs, %0d errors", cqe_seen, errors);

    // Step 4: status substitution on a write error
    $display("step 4: data write errors");
    error_lo.push_back(64'h0000_0005_0000_0200);
    error_hi.push_back(64'h0000_0005_0000_0400);
    error_lo.push_back(64'h0000_0005_0010_0200);
    error_hi.push_back(64'h0000_0005_0010_0400);
    start_d2h(400, SQ_DATA, 64'h0000_0005_0000_0000, 64'h0000_0005_0000_1000, 4096, 4096, '0,
              15'h0004);
    data_error_cmd[400] = 1'b1;
    start_d2h(401, SQ_DATA, 64'h0000_0005_0010_0000, 64'h0000_0005_0010_1000, 4096, 4096, 15'h0002,
              15'h0002);
    data_error_cmd[401] = 1'b1;
    start_d2h(402, SQ_OTHER, 64'h0000_0006_0000_0000, 64'h0000_0006_0000_1000, 4096, 4096, '0, '0);
    expected_frees += 3;
    wait_quiet("step 4");
    if (count_errors(ERR_DATA_WRITE) == 0) fail("no ERR_DATA_WRITE record");
    foreach (err_log[i]) begin
      if (err_log[i].code == ERR_DATA_WRITE &&
          !(err_log[i].tag_valid && (err_log[i].tag == 400 || err_log[i].tag == 401))) begin
        fail($sformatf("ERR_DATA_WRITE for tag %0d", err_log[i].tag));
      end
      if (err_log[i].code != ERR_DATA_WRITE) begin
        fail($sformatf("unexpected record code %h", err_log[i].code));
      end
    end
    $display("step 4: %0d CQEs, %0d records, %0d errors", cqe_seen, err_log.size(), errors);

    // Final accounting
    repeat (50) @(negedge clk);
    if (intr_seen != cqe_seen)
      fail($sformatf("%0d CQEs but %0d interrupt events", cqe_seen, intr_seen));
    foreach (byte_owner[addr]) begin
      if (!data_error_cmd[byte_owner[addr]] && !byte_written.exists(addr)) begin
        fail($sformatf("byte %h of tag %0d never written", addr, byte_owner[addr]));
        break;
      end
    end
    foreach (table_state[t]) if (table_state[t] != 0) fail($sformatf("tag %0d not freed", t));
    if (cpl_ctrl_fn_idle != '1) fail("a function is not idle at the end");

    if (errors != 0) $fatal(1, "FAIL tb_mbo_cpl_wr: %0d errors", errors);
    $display("PASS tb_mbo_cpl_wr (%0d CQEs, %0d cycles)", cqe_seen, cycle);
    $finish;
  end

endmodule

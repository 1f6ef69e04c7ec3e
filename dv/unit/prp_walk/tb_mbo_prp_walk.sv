// PRP walker unit testbench

module tb_mbo_prp_walk
  import mbo_pkg::*;
#(
    // Sizes of the walker, reduced for the layout size
    parameter int NUM_IO_TAGS = IO_TAGS,
    parameter int NUM_LIST_SLOTS = LIST_SLOTS
);
  localparam int NUM_TAGS_PF = num_tags_of(PF_FUNCS);

  // Waive unused bits for the whole bench. Model variables are plain ints wider than the
  // fields they feed, and the idle ports are checked by their valid flags only.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int CYCLES = 60000;
  localparam int POOL = 24;
  localparam int NEVER_POOL = 4;

  // Settings read by the walker include
  localparam string BENCH = "tb_mbo_prp_walk";
  localparam int FUNCS = PF_FUNCS;
  localparam int IOQ_PER_FUNC = PF_IOQ_PER_FUNC;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  `include "dv/unit/prp_walk/tb_mbo_prp_walk_dut.svh"

  // Reference context per tag
  bit                    model_valid        [  NUM_TAGS_PF];
  logic           [63:0] model_prp1         [  NUM_TAGS_PF];
  logic           [63:0] model_prp2         [  NUM_TAGS_PF];
  int unsigned           model_length       [  NUM_TAGS_PF];
  int unsigned           model_cursor       [  NUM_TAGS_PF];
  int unsigned           model_mps          [  NUM_TAGS_PF];
  int unsigned           model_fn           [  NUM_TAGS_PF];

  int unsigned           pool               [      POOL];
  int unsigned           never_pool         [NEVER_POOL];

  mbo_chunk_rsp_t        expect_rd          [         $];
  mbo_chunk_rsp_t        expect_wr          [         $];

  int                    closed_never;
  int                    closed_done;
  int                    closed_after_close;
  int                    second_page;
  int                    page_end_cut;
  int                    block_cut;
  int                    max_cut;
  int                    back_to_back;
  int                    big_pages;
  int                    small_pages;
  int unsigned           last_accept_tag;
  bit                    last_accept_valid;
  int unsigned           closed_tag_seen    [  NUM_TAGS_PF];
  int                    stops;
  int                    closes_after_reg;
  int                    stops_after_reg;

  // Translate the next chunk from the PRP rules
  function automatic mbo_chunk_rsp_t model_chunk(input int unsigned tag,
                                                 input int unsigned max_bytes);
    mbo_chunk_rsp_t rsp;
    longint unsigned page;
    longint unsigned first_bytes;
    longint unsigned cursor;
    longint unsigned to_page;
    longint unsigned addr;
    int unsigned left;
    int unsigned length;
    rsp     = '0;
    rsp.tag = TAG_W'(tag);
    if (tag >= NUM_TAGS_PF || !model_valid[tag] || model_cursor[tag] == model_length[tag]) begin
      rsp.status = CHUNK_CLOSED;
      if (tag < NUM_TAGS_PF && !model_valid[tag]) begin
        if (closed_tag_seen[tag] != 0) closed_after_close++;
        else closed_never++;
      end else begin
        closed_done++;
      end
      return rsp;
    end
    page        = 64'd4096 << model_mps[tag];
    first_bytes = page - (model_prp1[tag] % page);
    cursor      = longint'(model_cursor[tag]);
    if (cursor < first_bytes) begin
      addr    = model_prp1[tag] + cursor;
      to_page = first_bytes - cursor;
    end else begin
      addr    = model_prp2[tag] + (cursor - first_bytes);
      to_page = page - (cursor - first_bytes);
      second_page++;
    end
    left   = model_length[tag] - model_cursor[tag];
    length = min2(max_bytes, left);
    length = min2(length, int'(to_page));
    length = min2(length, 512 - int'(addr % 512));
    if (longint'(length) == to_page && length < left && length < max_bytes) page_end_cut++;
    if (length == 512 - int'(addr % 512) && length < left && length < max_bytes) block_cut++;
    if (length == max_bytes && length < left) max_cut++;
    model_cursor[tag] += length;
    rsp.fn     = FN_W'(model_fn[tag]);
    rsp.addr   = addr;
    rsp.length = CHUNK_W'(length);
    rsp.last   = model_cursor[tag] == model_length[tag];
    rsp.status = CHUNK_OK;
    return rsp;
  endfunction

  // Compare one response
  task automatic check_rsp(input string client, input mbo_chunk_rsp_t got,
                           ref mbo_chunk_rsp_t queue[$]);
    mbo_chunk_rsp_t want;
    if (unrequested(client, got, queue.size())) return;
    want = queue.pop_front();
    if (chunk_differs(got, want)) begin
      $display(
          "ERROR %s t=%0t tag %0d: got st %0d addr %h len %0d last %0d fn %0d, want st %0d addr %h len %0d last %0d fn %0d",
          client, $time, got.tag, got.status, got.addr, got.length, got.last, got.fn, want.status,
          want.addr, want.length, want.last, want.fn);
      errors++;
    end
    checked++;
  endtask

  // Draw a request tag
  function automatic int unsigned request_tag(input int unsigned previous);
    int unsigned roll;
    roll = pick(100);
    if (roll < 60) return previous;
    if (roll < 66) return never_pool[pick(NEVER_POOL)];
    return pool[pick(POOL)];
  endfunction

  function automatic int unsigned request_max();
    int unsigned roll;
    roll = pick(100);
    if (roll < 45) return 512;
    if (roll < 75) return 4 * (1 + pick(128));
    return 1 + pick(512);
  endfunction

  // Draw a registration
  function automatic mbo_prp_reg_t new_registration(input int unsigned tag);
    mbo_prp_reg_t reg_entry;
    longint unsigned page;
    longint unsigned offset;
    int unsigned limit;
    int unsigned roll;
    int unsigned mps;
    roll = pick(100);
    mps  = (roll < 45) ? 0 : (roll < 90) ? 4 : 1 + pick(3);
    if (mps == 4) big_pages++;
    else if (mps == 0) small_pages++;
    page   = 64'd4096 << mps;
    offset = 4 * longint'(pick(int'(page / 4)));
    if (pick(4) == 0) offset = 4 * longint'(pick(8));
    if (pick(8) == 0) offset = page - 4 * (longint'(pick(8)) + 1);
    reg_entry      = '0;
    reg_entry.tag  = TAG_W'(tag);
    reg_entry.fn   = FN_W'(pick(32));
    reg_entry.mps  = MPS_W'(mps);
    reg_entry.prp1 = {$urandom(), $urandom()} & ~(64'(page) - 1) | 64'(offset);
    reg_entry.prp2 = {$urandom(), $urandom()} & ~(64'(page) - 1);
    limit          = int'(2 * page - offset);
    roll           = pick(100);
    if (roll < 30) reg_entry.length = LEN_W'(4 * (1 + pick(160)));
    else if (roll < 40) reg_entry.length = LEN_W'(1 + pick(700));
    else if (roll < 50) reg_entry.length = LEN_W'(limit);
    else reg_entry.length = LEN_W'(4 * (1 + pick(limit / 4)));
    if (int'(reg_entry.length) > limit) reg_entry.length = LEN_W'(limit);
    return reg_entry;
  endfunction

  initial begin
    int unsigned rd_previous;
    int unsigned wr_previous;
    bit rd_take;
    bit wr_take;
    bit reg_take;
    bit close_take;
    int unsigned close_tag_value;
    mbo_prp_reg_t reg_entry;

    seed_bench();

    for (int i = 0; i < POOL; i++) begin
      pool[i] = (i < POOL / 2) ? pick(NUM_IO_TAGS) : ADMIN_TAG_BASE + pick(ADMIN_TAGS_PF);
    end
    for (int i = 0; i < NEVER_POOL; i++) begin
      never_pool[i] = 1000 + i;
    end
    for (int i = 0; i < POOL; i++) begin
      for (int j = 0; j < NEVER_POOL; j++) begin
        if (pool[i] == never_pool[j]) pool[i] = 5;
      end
    end

    rd_take     = 1'b0;
    wr_take     = 1'b0;
    rd_previous = pool[0];
    wr_previous = pool[1];
    reset_walker();

    for (int cycle = 0; cycle < CYCLES + 40; cycle++) begin
      bit stimulus;
      @(negedge clk);
      stimulus = cycle < CYCLES;

      // Check responses of the last edge
      if (walk_rd_rsp_valid) check_rsp("rd", walk_rd_rsp, expect_rd);
      if (walk_wr_rsp_valid) check_rsp("wr", walk_wr_rsp, expect_wr);
      if (walk_parse_release_valid || walk_parse_slot_free_valid || walk_cpl_derr_valid ||
          walk_hport_ar_valid || walk_err_valid) begin
        $display("ERROR list or error port active without list commands");
        errors++;
      end

      // Drive new requests where the last one was taken
      if (!rd_walk_req_valid || rd_take) begin
        rd_walk_req_valid = stimulus && pick(100) < 70;
        rd_previous = request_tag(rd_previous);
        rd_walk_req.tag = TAG_W'(rd_previous);
        rd_walk_req.max_bytes = CHUNK_W'(request_max());
      end
      if (!wr_walk_req_valid || wr_take) begin
        wr_walk_req_valid = stimulus && pick(100) < 50;
        wr_previous = (pick(100) < 30) ? rd_previous : request_tag(wr_previous);
        wr_walk_req.tag = TAG_W'(wr_previous);
        wr_walk_req.max_bytes = CHUNK_W'(request_max());
      end

      // Drive a close, a stop and a registration
      // A close is held until the walker takes it. A stop is a single pulse. Some closes and
      // stops hit the tag registered in the cycle before.
      if (!cpl_walk_close_valid || close_take) begin
        cpl_walk_close_valid = 1'b0;
        if (stimulus && reg_take && pick(100) < 5) begin
          cpl_walk_close_valid = 1'b1;
          cpl_walk_close.tag   = parse_walk_reg.tag;
          closes_after_reg++;
        end else if (stimulus && pick(100) < 4) begin
          int unsigned candidate;
          candidate = pool[pick(POOL)];
          if (model_valid[candidate] && (model_cursor[candidate] == model_length[candidate] ||
                                         pick(4) == 0)) begin
            cpl_walk_close_valid = 1'b1;
            cpl_walk_close.tag   = TAG_W'(candidate);
          end
        end
      end
      cpl_walk_stop_valid = 1'b0;
      if (stimulus && reg_take && pick(100) < 10) begin
        cpl_walk_stop_valid = 1'b1;
        cpl_walk_stop.tag   = parse_walk_reg.tag;
        stops_after_reg++;
      end else if (stimulus && pick(100) < 2) begin
        int unsigned candidate;
        candidate = pool[pick(POOL)];
        if (model_valid[candidate]) begin
          cpl_walk_stop_valid = 1'b1;
          cpl_walk_stop.tag   = TAG_W'(candidate);
        end
      end
      parse_walk_reg_valid = 1'b0;
      if (stimulus && pick(100) < 6) begin
        int unsigned candidate;
        candidate = pool[pick(POOL)];
        if (!model_valid[candidate] &&
            !(cpl_walk_close_valid && cpl_walk_close.tag == TAG_W'(candidate)) &&
            !(cpl_walk_stop_valid && cpl_walk_stop.tag == TAG_W'(candidate))) begin
          parse_walk_reg_valid = 1'b1;
          parse_walk_reg = new_registration(candidate);
        end
      end

      // Apply the handshakes of the coming edge to the model
      // Requests see the context as it was before this cycle's close, stop and registration.
      // An offered close or a stop ends the chunks of its tag at once, and a held close keeps it
      // from being registered again until taken.
      #1;
      reg_take   = parse_walk_reg_valid && walk_parse_reg_ready;
      rd_take    = rd_walk_req_valid && walk_rd_req_ready;
      wr_take    = wr_walk_req_valid && walk_wr_req_ready;
      close_take = cpl_walk_close_valid && walk_cpl_close_ready;
      if (rd_take) begin
        if (last_accept_valid && last_accept_tag == int'(rd_walk_req.tag)) back_to_back++;
        expect_rd.push_back(model_chunk(int'(rd_walk_req.tag), int'(rd_walk_req.max_bytes)));
      end
      if (wr_take) begin
        if (last_accept_valid && last_accept_tag == int'(wr_walk_req.tag)) back_to_back++;
        expect_wr.push_back(model_chunk(int'(wr_walk_req.tag), int'(wr_walk_req.max_bytes)));
      end
      last_accept_valid = rd_take || wr_take;
      last_accept_tag   = rd_take ? int'(rd_walk_req.tag) : int'(wr_walk_req.tag);
      if (cpl_walk_close_valid) begin
        close_tag_value = int'(cpl_walk_close.tag);
        model_valid[close_tag_value] = 1'b0;
        closed_tag_seen[close_tag_value] = 1;
      end
      if (cpl_walk_stop_valid) begin
        model_valid[int'(cpl_walk_stop.tag)] = 1'b0;
        stops++;
      end
      if (reg_take) begin
        reg_entry                   = parse_walk_reg;
        model_valid[reg_entry.tag]  = 1'b1;
        model_prp1[reg_entry.tag]   = reg_entry.prp1;
        model_prp2[reg_entry.tag]   = reg_entry.prp2;
        model_length[reg_entry.tag] = int'(reg_entry.length);
        model_cursor[reg_entry.tag] = 0;
        model_mps[reg_entry.tag]    = int'(reg_entry.mps);
        model_fn[reg_entry.tag]     = int'(reg_entry.fn);
      end

      if (cycle % 10000 == 0) begin
        $display("tb_mbo_prp_walk: cycle %0d, %0d responses checked, %0d errors", cycle, checked,
                 errors);
      end
    end

    check_answered(expect_rd.size(), expect_wr.size());

    $display("tb_mbo_prp_walk: %0d responses, %0d back-to-back same tag, %0d second page", checked,
             back_to_back, second_page);
    $display("tb_mbo_prp_walk: cuts by page end %0d, 512-byte boundary %0d, max_bytes %0d",
             page_end_cut, block_cut, max_cut);
    $display("tb_mbo_prp_walk: closed never registered %0d, after close %0d, finished %0d",
             closed_never, closed_after_close, closed_done);
    $display("tb_mbo_prp_walk: registrations with 4 KiB pages %0d, 64 KiB pages %0d", small_pages,
             big_pages);
    $display("tb_mbo_prp_walk: %0d stops, %0d closes and %0d stops in the cycle after the registration",
             stops, closes_after_reg, stops_after_reg);

    // Require the interesting cases and end the run
    finish_bench(checked < 20000 || back_to_back < 2000 || second_page < 500 || page_end_cut < 20 ||
                 block_cut < 500 || max_cut < 500 || closed_never < 100 ||
                 closed_after_close < 50 || closed_done < 100 || small_pages < 50 ||
                 big_pages < 50 || stops < 100 || closes_after_reg < 20 || stops_after_reg < 20);
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

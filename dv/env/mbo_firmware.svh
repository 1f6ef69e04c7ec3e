// Firmware model

class mbo_fwc_op;
  mbo_fwc_req_t req;
  mbo_fwc_rsp_t rsp;
  bit done;
endclass

class mbo_vendor_rec;
  bit [FN_W-1:0] fn;
  bit [15:0] cid;
  mbo_h2d_data detail;
endclass

class mbo_firmware;
  mbo_env env;
  virtual mbo_tb_if vif;

  // Knobs
  int unsigned err_drain_gap = 0;
  int unsigned mbx_bp_pct = 0;
  int unsigned fwc_rsp_bp_pct = 0;
  bit shutdown_ack = 1;

  // Size of the one log that Get Log Page returns. The opcode is not in the standard tables, so
  // a test that uses it loads it with the FIXED rule at this size.
  int unsigned log_page_bytes = 16384;

  // Logs
  mbo_err_rec_t err_log[$];
  mbo_mbx_t mbx_log[$];
  bit [63:0] mbx_offered[$];
  bit [63:0] mbx_taken[$];
  mbo_vendor_rec vendor_h2d[$];
  bit [31:0] arb_feature[TB_FUNCS];

  // Coalescing as programmed, for the bound on each MSI-X message
  int unsigned coal_thr[TB_FUNCS];
  int unsigned coal_time[TB_FUNCS];
  bit coal_cd[int];
  int unsigned tick = 57500;
  mbo_mbx_t aer_held[$];
  int shutdown_fns[$];

  // Tagged I/O error records kept instead of completed at once
  bit hold_err_tags = 0;
  mbo_err_rec_t err_held[$];

  // Control port
  mbo_fwc_op fwc_pending[$];
  mbo_fwc_op fwc_wait[$];
  mbo_fwc_op fwc_current;
  bit fwc_rsp_ready;

  // Mailbox and error stream
  mbo_mbx_t mbx_queue[$];
  mbo_offer_tracker mbx_offer = new;
  bit mbx_ready;
  bit err_ready;
  int unsigned err_gap_left;

  // Admin data in flight
  mbo_h2d_data admin_h2d[int unsigned];
  longint unsigned admin_done;
  int unsigned generation;

  function new(mbo_env env, virtual mbo_tb_if vif);
    this.env = env;
    this.vif = vif;
    foreach (arb_feature[i]) arb_feature[i] = 32'h3;
    foreach (coal_thr[i]) begin
      coal_thr[i] = 0;
      coal_time[i] = 0;
    end
  endfunction

  // The block raises a short tick to twice its vector count
  function int unsigned effective_tick();
    int unsigned floor = 2 * TB_FUNCS * TB_QUEUES_PER_FUNC;
    return tick < floor ? floor : tick;
  endfunction

  // Longest wait from an acknowledged CQE to its vector becoming due, in cycles
  function longint unsigned coal_wait(int fn, int vector);
    if (vector == 0 || coal_thr[fn] == 0) return 0;
    if (coal_cd.exists(fn * 1024 + vector) && coal_cd[fn * 1024 + vector]) return 0;
    return (longint'(coal_time[fn]) + 64'd1) * longint'(effective_tick());
  endfunction

  function bit idle();
    return mbx_queue.size() == 0 && fwc_pending.size() == 0 && fwc_wait.size() == 0;
  endfunction

  // Control port request, responses return in request order
  task fwc(mbo_fwc_req_t req, output mbo_fwc_rsp_t rsp);
    mbo_fwc_op op = new;
    int unsigned started = generation;
    op.req = req;
    fwc_pending.push_back(op);
    while (!op.done && generation == started) mbo_wait::cycle();
    rsp = op.rsp;
    if (!op.done) rsp.status = FWS_NOT_READY;
  endtask

  task fwc_expect_ok(mbo_fwc_req_t req, string what);
    mbo_fwc_rsp_t rsp;
    fwc(req, rsp);
    if (rsp.status != FWS_OK) env.fail($sformatf("firmware %s: status %0d", what, rsp.status));
  endtask

  // Opcode and namespace tables
  task set_opcode(bit admin, bit [7:0] opcode, mbo_dir_e dir, mbo_len_rule_e len_rule,
                  int unsigned fixed_dwords = 0);
    mbo_fwc_req_t req = '0;
    mbo_opcode_ent_t entry = '0;
    entry.supported = 1;
    entry.dir = dir;
    entry.len_rule = len_rule;
    entry.fixed_dwords = 22'(fixed_dwords);
    req.op = FWC_SET_OPCODE;
    req.aux = {7'd0, admin, opcode};
    req.data = 32'(entry);
    fwc_expect_ok(req, $sformatf("%s opcode %h", admin ? "admin" : "I/O", opcode));
    if (!admin) env.be.io_dir[opcode] = dir;
  endtask

  task set_namespace(int fn, int unsigned nsid, bit [1:0] lbads);
    mbo_fwc_req_t req = '0;
    mbo_ns_ent_t entry = '0;
    entry.valid = 1;
    entry.lbads = lbads;
    req.op = FWC_SET_NAMESPACE;
    req.fn = FN_W'(fn);
    req.aux = 16'(nsid - 1);
    req.data = 32'(entry);
    fwc_expect_ok(req, $sformatf("namespace %0d of function %0d", nsid, fn));
  endtask

  task load_tables();
    set_opcode(0, 8'h00, DIR_NONE, LEN_NONE);
    set_opcode(0, 8'h01, DIR_H2D, LEN_BLOCKS);
    set_opcode(0, 8'h02, DIR_D2H, LEN_BLOCKS);
    set_opcode(1, 8'h00, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h01, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h04, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h05, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h06, DIR_D2H, LEN_FIXED, 1024);
    set_opcode(1, 8'h09, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'h0A, DIR_NONE, LEN_NONE);
    set_opcode(1, 8'hC1, DIR_H2D, LEN_DWORDS);
    set_opcode(1, 8'hC2, DIR_D2H, LEN_DWORDS);
    for (int fn = 0; fn < TB_FUNCS; fn++) begin
      set_namespace(fn, 1, 2'd0);
      set_namespace(fn, 2, 2'd3);
    end
  endtask

  // Admin service time drawn per command. With a nonzero range the commands are served side by
  // side, each after its own delay, so a slow one does not hold up the rest.
  int unsigned admin_delay_min = 0;
  int unsigned admin_delay_max = 0;

  // Admin command service
  task run();
    fork
      ack_shutdowns();
    join_none
    forever begin
      mbo_mbx_t entry;
      while (mbx_queue.size() == 0) mbo_wait::cycle();
      entry = mbx_queue.pop_front();
      if (admin_delay_max == 0) serve_admin(entry);
      else serve_later(entry);
    end
  endtask

  // Serve one admin command after its delay unless a device reset comes first
  task serve_later(mbo_mbx_t entry);
    int unsigned delay = $urandom_range(admin_delay_min, admin_delay_max);
    int unsigned started = generation;
    fork
      begin
        mbo_wait::cycles(delay);
        if (generation == started) serve_admin(entry);
      end
    join_none
  endtask

  // Shutdown acknowledgement
  task ack_shutdowns();
    forever begin
      mbo_fwc_req_t req = '0;
      mbo_fwc_rsp_t rsp;
      int unsigned started;
      while (shutdown_fns.size() == 0) mbo_wait::cycle();
      req.op = FWC_SHUTDOWN_ACK;
      req.fn = FN_W'(shutdown_fns.pop_front());
      started = generation;
      fwc(req, rsp);
      if (generation != started) continue;
      if (rsp.status != FWS_OK)
        env.fail($sformatf("shutdown acknowledgement of function %0d answered %0d", req.fn,
                           rsp.status));
      else env.note($sformatf("firmware: shutdown of function %0d acknowledged", req.fn));
    end
  endtask

  function int unsigned expected_length(bit [SQE_W-1:0] sqe);
    case (sqe[7:0])
      8'h06: return 4096;
      8'h02: return log_page_bytes;
      8'hC1, 8'hC2: return (mbo_sqe_dword(sqe, 10) + 1) * 4;
      default: return 0;
    endcase
  endfunction

  task serve_admin(mbo_mbx_t entry);
    bit [SQE_W-1:0] sqe = entry.sqe;
    bit [7:0] opcode = sqe[7:0];
    bit [31:0] cdw10 = mbo_sqe_dword(sqe, 10);
    bit [31:0] cdw11 = mbo_sqe_dword(sqe, 11);
    bit [63:0] prp1 = {mbo_sqe_dword(sqe, 7), mbo_sqe_dword(sqe, 6)};
    bit [14:0] status = 0;
    bit [31:0] dw0 = 0;
    mbo_fwc_req_t req = '0;
    mbo_fwc_rsp_t rsp;
    mbo_cpl_req_t cpl;
    int fn = int'(entry.fn);
    int unsigned started = generation;

    // Reported check failures complete at once with no data
    if (entry.check != ERR_NONE) begin
      if (!mbo_err_status(entry.check, status)) begin
        env.fail($sformatf("mailbox tag %0d carries unknown check code %h", entry.tag,
                           entry.check));
        status = NVME_SC_INTERNAL;
      end
    end else begin
      if (int'(entry.length) != expected_length(sqe))
        env.fail($sformatf("mailbox tag %0d opcode %h: length %0d, expected %0d", entry.tag,
                           opcode, entry.length, expected_length(sqe)));
      req.fn = entry.fn;
      req.qid = QID_W'(cdw10[15:0]);
      case (opcode)
        8'h05: begin
          req.op = FWC_CREATE_CQ;
          req.addr = prp1;
          req.size = cdw10[31:16];
          req.aux = cdw11[31:16];
          req.flags = {6'd0, cdw11[1], cdw11[0]};
          fwc(req, rsp);
          status = mbo_fws_status(rsp.status);
        end
        8'h01: begin
          req.op = FWC_CREATE_SQ;
          req.addr = prp1;
          req.size = cdw10[31:16];
          req.aux = cdw11[31:16];
          req.flags = {4'd0, cdw11[2:1], 1'b0, cdw11[0]};
          fwc(req, rsp);
          status = mbo_fws_status(rsp.status);
        end
        8'h00, 8'h04: begin
          req.op = opcode == 8'h00 ? FWC_DELETE_SQ : FWC_DELETE_CQ;
          fwc(req, rsp);
          status = mbo_fws_status(rsp.status);
        end
        8'h0C: begin
          aer_held.push_back(entry);
          return;
        end
        8'h06: send_admin_data(entry.tag, 4096, {56'd0, cdw10[7:0]});
        8'h02: send_admin_data(entry.tag, log_page_bytes, {32'd0, mbo_sqe_dword(sqe, 12)});
        8'hC2: send_admin_data(entry.tag, int'(entry.length), {32'd0, mbo_sqe_dword(sqe, 12)});
        8'hC1: begin
          mbo_vendor_rec record = new;
          while (!admin_h2d.exists(int'(entry.tag)) && generation == started) mbo_wait::cycle();
          if (generation != started) return;
          record.fn = entry.fn;
          record.cid = sqe[31:16];
          record.detail = admin_h2d[int'(entry.tag)];
          admin_h2d.delete(int'(entry.tag));
          if (record.detail.data.size() != int'(entry.length))
            env.fail($sformatf("vendor H2D tag %0d: %0d bytes, expected %0d", entry.tag,
                               record.detail.data.size(), entry.length));
          vendor_h2d.push_back(record);
        end
        8'h09, 8'h0A: begin
          case (cdw10[7:0])
            8'h07: dw0 = {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)};
            8'h01: begin
              if (opcode == 8'h09) begin
                req.op = FWC_SET_ARB;
                req.data = {cdw11[31:8], 5'd0, cdw11[2:0]};
                fwc(req, rsp);
                status = mbo_fws_status(rsp.status);
                if (rsp.status == FWS_OK) arb_feature[fn] = req.data;
              end else begin
                dw0 = arb_feature[fn];
              end
            end
            default: status = NVME_SC_INVALID_FIELD;
          endcase
        end
        default: status = NVME_SC_INVALID_OPCODE;
      endcase
    end

    // Drop the completion of a command that a device reset overtook
    if (generation != started) return;
    cpl.tag = entry.tag;
    cpl.status = status;
    cpl.dw0 = dw0;
    cpl.dw1 = 0;
    env.cpl_port.send(cpl);
    admin_done++;
  endtask

  // Complete the held error records with their suggested status
  function void release_err_tags();
    foreach (err_held[i]) begin
      mbo_cpl_req_t cpl;
      bit [14:0] status;
      void'(mbo_err_status(err_held[i].code, status));
      cpl.tag = err_held[i].tag;
      cpl.status = status;
      cpl.dw0 = 0;
      cpl.dw1 = 0;
      env.cpl_port.send(cpl);
    end
    err_held.delete();
  endfunction

  // Complete the held Asynchronous Event Requests of one function
  function void release_aers(int fn, bit [31:0] dw0);
    mbo_mbx_t kept[$];
    foreach (aer_held[i]) begin
      if (int'(aer_held[i].fn) == fn) begin
        mbo_cpl_req_t cpl;
        cpl.tag = aer_held[i].tag;
        cpl.status = 0;
        cpl.dw0 = dw0;
        cpl.dw1 = 0;
        env.cpl_port.send(cpl);
        admin_done++;
      end else begin
        kept.push_back(aer_held[i]);
      end
    end
    aer_held = kept;
  endfunction

  // Control port settings
  task set_arb(int fn, int hpw, int mpw, int lpw, int ab);
    mbo_fwc_req_t req = '0;
    req.op = FWC_SET_ARB;
    req.fn = FN_W'(fn);
    req.data = {8'(hpw), 8'(mpw), 8'(lpw), 5'd0, 3'(ab)};
    fwc_expect_ok(req, $sformatf("arbitration of function %0d", fn));
    arb_feature[fn] = req.data;
  endtask

  task set_fn_arb(int fn, int limit, int weight);
    mbo_fwc_req_t req = '0;
    req.op = FWC_SET_FN_ARB;
    req.fn = FN_W'(fn);
    req.data = {5'd0, 11'(limit), 8'd0, 8'(weight)};
    fwc_expect_ok(req, $sformatf("function arbitration of function %0d", fn));
  endtask

  task set_coalesce(int fn, int thr, int time_units);
    mbo_fwc_req_t req = '0;
    req.op = FWC_SET_COALESCE;
    req.fn = FN_W'(fn);
    req.data = {16'd0, 8'(time_units), 8'(thr)};

    // Record a longer wait before the block takes it and a shorter one only after, so CQEs
    // counted under either setting keep the longer bound.
    if (thr != 0 && (coal_thr[fn] == 0 || time_units > coal_time[fn])) begin
      coal_thr[fn] = thr;
      coal_time[fn] = time_units;
    end
    fwc_expect_ok(req, $sformatf("coalescing of function %0d", fn));
    coal_thr[fn] = thr;
    coal_time[fn] = time_units;
  endtask

  task set_vector_cd(int fn, int vector, bit cd);
    mbo_fwc_req_t req = '0;
    req.op = FWC_SET_COALESCE;
    req.fn = FN_W'(fn);
    req.aux = {1'b1, 6'd0, 9'(vector)};
    req.data = {15'd0, cd, 16'd0};
    if (!cd) coal_cd[fn * 1024 + vector] = 0;
    fwc_expect_ok(req, $sformatf("CD of vector %0d of function %0d", vector, fn));
    coal_cd[fn * 1024 + vector] = cd;
  endtask

  task set_tick(int unsigned cycles);
    mbo_fwc_req_t req = '0;
    req.op = FWC_SET_TICK;
    req.data = {8'd0, 24'(cycles)};
    if (cycles > tick) tick = cycles;
    fwc_expect_ok(req, $sformatf("tick of %0d cycles", cycles));
    tick = cycles;
  endtask

  task send_admin_data(bit [TAG_W-1:0] tag, int unsigned length, bit [63:0] slba);
    mbo_d2h_job job;
    int unsigned started = generation;
    if (length == 0) return;
    job = env.d2h_port.start(tag, length, 0, slba, 1);
    while (!job.done && generation == started) mbo_wait::cycle();
  endtask

  function void d2h_done(mbo_d2h_job job);
  endfunction

  function void h2d_done(mbo_h2d_data done);
    if (admin_h2d.exists(int'(done.tag)))
      env.fail($sformatf("admin H2D data of tag %0d arrived twice", done.tag));
    admin_h2d[int'(done.tag)] = done;
  endfunction

  // Mailbox entry
  function void accept_mbx();
    mbo_mbx_t entry = vif.mbx;
    if (int'(entry.tag) < ADMIN_TAG_BASE || int'(entry.tag) >= num_tags_of(TB_FUNCS))
      env.fail($sformatf("mailbox carries tag %0d outside the admin pool", entry.tag));
    else if (TB_FUNCS > 1 && (int'(entry.tag) - ADMIN_TAG_BASE) / ADMIN_TAGS_PER_VF != int'(entry.fn))
      env.fail($sformatf("mailbox carries tag %0d for function %0d", entry.tag, entry.fn));
    if (int'(entry.fn) >= TB_FUNCS)
      env.fail($sformatf("mailbox carries function %0d", entry.fn));
    mbx_log.push_back(entry);
    mbx_offered.push_back(mbx_offer.offer_cycle);
    mbx_taken.push_back(env.cycle);
    mbx_queue.push_back(entry);
  endfunction

  // Error record
  function void accept_err();
    mbo_err_rec_t record = vif.err_record;
    bit [14:0] status;
    err_log.push_back(record);
    if (record.code == EVT_SHUTDOWN_REQ && shutdown_ack) shutdown_fns.push_back(int'(record.fn));

    // A list error after release only marks the data of a tag that the back end holds. Its
    // record carries no SQ, so it is also known when it arrives after the completion.
    if ((record.code == ERR_LIST_READ || record.code == ERR_LIST_ENTRY) &&
        (record.qid == 0 || env.be.in_flight.exists(int'(record.tag)) ||
         env.be.h2d_discard.exists(int'(record.tag))))
      return;
    if (hold_err_tags && record.tag_valid && int'(record.tag) < IO_TAGS &&
        mbo_err_status(record.code, status)) begin
      err_held.push_back(record);
      return;
    end
    if (record.tag_valid && int'(record.tag) < IO_TAGS && mbo_err_status(record.code, status)) begin
      mbo_cpl_req_t cpl;
      cpl.tag = record.tag;
      cpl.status = status;
      cpl.dw0 = 0;
      cpl.dw1 = 0;
      env.cpl_port.send(cpl);
    end
  endfunction

  // Per-cycle update before the edge
  function void sample();
    if (fwc_current != null && vif.fwc_req_ready) begin
      fwc_wait.push_back(fwc_pending.pop_front());
    end
    if (vif.fwc_rsp_valid && fwc_rsp_ready) begin
      if (fwc_wait.size() == 0) begin
        env.fail("firmware control response without a request");
      end else begin
        mbo_fwc_op op = fwc_wait.pop_front();
        op.rsp = vif.fwc_rsp;
        op.done = 1;
      end
    end
    mbx_offer.update(vif.mbx_valid, mbx_ready, env.cycle);
    if (vif.mbx_valid && mbx_ready) accept_mbx();
    if (vif.err_valid && err_ready) begin
      accept_err();
      err_gap_left = err_drain_gap;
    end else if (err_gap_left != 0) begin
      err_gap_left--;
    end

    fwc_current = fwc_pending.size() != 0 ? fwc_pending[0] : null;
    fwc_rsp_ready = !mbo_chance(fwc_rsp_bp_pct);
    mbx_ready = !mbo_chance(mbx_bp_pct);
    err_ready = err_gap_left == 0;
  endfunction

  // Outputs after the edge
  function void drive();
    vif.fwc_req_valid <= fwc_current != null;
    if (fwc_current != null) vif.fwc_req <= fwc_current.req;
    vif.fwc_rsp_ready <= fwc_rsp_ready;
    vif.mbx_ready <= mbx_ready;
    vif.err_ready <= err_ready;
  endfunction

  function void reset();
    fwc_pending.delete();
    fwc_wait.delete();
    fwc_current = null;
    mbx_queue.delete();
    mbx_offer.reset();
    admin_h2d.delete();
    aer_held.delete();
    err_held.delete();
    shutdown_fns.delete();
    err_gap_left = 0;
    generation++;
  endfunction
endclass

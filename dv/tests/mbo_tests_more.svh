// Register, error path and arbitration tests

class mbo_fetch_log extends mbo_mem_observer;
  mbo_ref_model model;
  int qids[$];
  int unsigned entries[$];
  bit [63:0] cycles[$];

  function new(mbo_ref_model model);
    this.model = model;
  endfunction

  virtual function void access(mbo_mem_access a);
    mbo_ref_sq sq;
    if (a.is_write || int'(a.id) < ID_FETCH_BASE || int'(a.id) >= ID_WALK_BASE) return;
    sq = model.sq_at(a.addr);
    qids.push_back(sq == null ? -1 : sq.qid);
    entries.push_back(a.len / 64);
    cycles.push_back(a.cycle);
  endfunction
endclass

class mbo_dup_cpl extends mbo_be_observer;
  mbo_env env;
  int unsigned io_left;
  int unsigned admin_left;
  int tags[$];

  function new(mbo_env env);
    this.env = env;
  endfunction

  // Send the same completion again in the next cycle, with DW0 changed so a wrong CQE shows
  virtual function void completion_sent(mbo_cpl_req_t request);
    bit admin = int'(request.tag) >= ADMIN_TAG_BASE;
    if (admin ? admin_left == 0 : io_left == 0) return;
    if (admin) admin_left--;
    else io_left--;
    request.dw0 = ~request.dw0;
    tags.push_back(int'(request.tag));
    env.cpl_port.send(request);
  endfunction
endclass

class mbo_tests_more extends mbo_tests;

  // Start the model, scoreboard and host without an enable
  static task start_bare();
    model = new;
    sb = new(env, model);
    host = new(env, model, sb);
    fork
      sb.run();
      host.monitor();
    join_none
  endtask

  static task expect_reg(bit [13:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    bit [1:0] resp;
    env.bar.read32(host.fn, addr, value, resp);
    if (resp != RESP_OKAY)
      env.fail($sformatf("%s: read of %h answered %0d", what, addr, resp));
    else if (value != expected)
      env.fail($sformatf("%s: %h reads %h, expected %h", what, addr, value, expected));
  endtask

  static task expect_slverr_read(bit [13:0] addr);
    bit [31:0] value;
    bit [1:0] resp;
    env.bar.read32(host.fn, addr, value, resp);
    expect_true(resp == RESP_SLVERR,
                $sformatf("unaligned read of %h answered %0d with %h", addr, resp, value));
  endtask

  static task expect_slverr_write(bit [13:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [1:0] resp;
    env.bar.write(host.fn, addr, data, strb, resp);
    expect_true(resp == RESP_SLVERR,
                $sformatf("write of %h to %h with strobes %h answered %0d", data, addr, strb,
                          resp));
  endtask

  static task wait_cycles(int unsigned count);
    repeat (count) @(posedge env.vif.clk);
  endtask

  static function int count_records(bit [7:0] code);
    int count = 0;
    foreach (env.fw.err_log[i]) if (env.fw.err_log[i].code == code) count++;
    return count;
  endfunction

  static task wait_record(bit [7:0] code, int unsigned prior, string what);
    int unsigned waited = 0;
    while (count_records(code) <= prior && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(waited < 20000, $sformatf("%s: no record %h", what, code));
  endtask

  static task regs_reset();
    int unsigned vectors = TB_QUEUES_PER_FUNC;
    bit [13:0] reserved[5] = '{14'h018, 14'h038, 14'h0F00, 14'h0FFC, 14'h3FFC};
    bit [13:0] read_only[5] = '{14'h00, 14'h04, 14'h08, 14'h1C, 14'h20};
    bit [31:0] value;
    int polls = 0;
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    start_bare();

    // Read every reset value
    env.note("tests: register reset values");
    expect_reg(14'h00, 32'h1E03_FFFF, "CAP low");
    expect_reg(14'h04, 32'h0040_0020, "CAP high");
    expect_reg(14'h08, 32'h0001_0400, "VS");
    expect_reg(14'h0C, 32'h0, "INTMS");
    expect_reg(14'h10, 32'h0, "INTMC");
    expect_reg(14'h14, 32'h0, "CC");
    expect_reg(14'h1C, 32'h0, "CSTS");
    expect_reg(14'h20, 32'h0, "NSSR");
    expect_reg(14'h24, 32'h0, "AQA");
    expect_reg(14'h28, 32'h0, "ASQ low");
    expect_reg(14'h2C, 32'h0, "ASQ high");
    expect_reg(14'h30, 32'h0, "ACQ low");
    expect_reg(14'h34, 32'h0, "ACQ high");
    foreach (reserved[i]) expect_reg(reserved[i], 32'h0, "reserved");
    for (int q = 0; q <= TB_IOQ_PER_FUNC; q++) begin
      expect_reg(14'h1000 + 14'(8 * q), 32'h0, $sformatf("SQ %0d tail doorbell", q));
      expect_reg(14'h1004 + 14'(8 * q), 32'h0, $sformatf("CQ %0d head doorbell", q));
    end
    for (int v = 0; v < vectors; v++)
      expect_reg(14'h200C + 14'(16 * v), 32'h1, $sformatf("MSI-X vector %0d control", v));
    for (int k = 0; k < (vectors + 31) / 32; k++)
      expect_reg(14'h3000 + 14'(4 * k), 32'h0, $sformatf("PBA dword %0d", k));
    env.note($sformatf("tests: reset values read, %0d vectors", vectors));

    // Write read-only and reserved addresses
    foreach (read_only[i]) host.reg_write(read_only[i], 32'hFFFF_FFFF);
    foreach (reserved[i]) host.reg_write(reserved[i], 32'hFFFF_FFFF);
    expect_reg(14'h00, 32'h1E03_FFFF, "CAP low after a write");
    expect_reg(14'h04, 32'h0040_0020, "CAP high after a write");
    expect_reg(14'h08, 32'h0001_0400, "VS after a write");
    expect_reg(14'h1C, 32'h0, "CSTS after a write");
    expect_reg(14'h20, 32'h0, "NSSR after a write");
    foreach (reserved[i]) expect_reg(reserved[i], 32'h0, "reserved after a write");

    // Check the writable fields while disabled
    host.reg_write(14'h24, 32'hFFFF_FFFF);
    expect_reg(14'h24, 32'h0FFF_0FFF, "AQA fields");
    host.reg_write(14'h28, 32'hFFFF_FFFF);
    host.reg_write(14'h2C, 32'hFFFF_FFFF);
    host.reg_write(14'h30, 32'hFFFF_FFFF);
    host.reg_write(14'h34, 32'hFFFF_FFFF);
    expect_reg(14'h28, 32'hFFFF_F000, "ASQ low fields");
    expect_reg(14'h2C, 32'hFFFF_FFFF, "ASQ high fields");
    expect_reg(14'h30, 32'hFFFF_F000, "ACQ low fields");
    expect_reg(14'h34, 32'hFFFF_FFFF, "ACQ high fields");
    host.reg_write(14'h14, 32'h00FF_3FFE);
    expect_reg(14'h14, 32'h00FF_3FF0, "CC fields while disabled");
    expect_reg(14'h1C, 32'h0, "CSTS after CC fields");
    host.reg_write(14'h14, 32'h0);
    for (bit [13:0] a = 14'h24; a <= 14'h34; a += 4) host.reg_write(a, 32'h0);
    env.note("tests: field masks checked while disabled");

    // Try field changes while ready
    host.load_tables();
    host.enable(0);
    host.make_frames(64);
    expect_reg(14'h14, 32'h0046_0001, "CC after enable");
    host.reg_write(14'h14, {8'd0, 4'd5, 4'd7, 2'd0, 3'd1, 4'd2, 3'd1, 3'd0, 1'b1});
    expect_reg(14'h14, 32'h0046_0001, "CC after a field write while ready");
    host.reg_write(14'h14, 32'h0046_000F);
    expect_reg(14'h14, 32'h0046_0001, "CC after a reserved-bit write while ready");
    expect_reg(14'h1C, 32'h1, "CSTS after CC writes while ready");
    env.note("tests: CC fields held while ready");

    // Run traffic on 4 KiB pages
    pairs(2, 16, 16, sqs);
    for (int n = 0; n < 8; n++) host.rw(sqs[n % 2], n % 2, 4096, two_page_offset(4096), c);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.wait_done();
    host.settle();

    // Shut down with an MPS change in the same write
    void'(model.expect_record(EVT_SHUTDOWN_REQ, host.fn));
    void'(model.expect_record(EVT_SHUTDOWN_DONE, host.fn));
    host.reg_write(14'h14, {8'd0, 4'd4, 4'd6, 2'd1, 3'd0, 4'd3, 3'd0, 3'd0, 1'b1});
    expect_reg(14'h14, 32'h0046_4001, "CC after SHN with an MPS change");
    do begin
      host.reg_read(14'h1C, value);
      polls++;
    end while (value[3:2] != 2'd2 && polls < 1000);
    expect_true(value == 32'h9, $sformatf("regs_reset: CSTS %h after shutdown", value));
    env.note($sformatf("tests: shutdown done after %0d polls", polls));
    host.final_check();
  endtask

  static task bar_access_errors();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    mbo_ref_cmd held[$];
    bit [3:0] strobes[4] = '{4'h3, 4'h7, 4'h0, 4'hE};
    bit [31:0] vector_data;
    setup(env);
    pairs(1, 8, 8, sqs);
    host.db_pct = 0;

    // Ring doorbells with partial strobes
    for (int n = 0; n < 2; n++) begin
      flush(sqs[0], c);
      held.push_back(c);
    end
    foreach (strobes[i]) begin
      void'(model.expect_record(ERR_BAR_ACCESS, host.fn));
      expect_slverr_write(14'h1008, 32'd2, strobes[i]);
    end
    void'(model.expect_record(ERR_BAR_ACCESS, host.fn));
    expect_slverr_write(14'h100C, 32'd0, 4'h1);
    env.note("tests: doorbells with partial strobes written");

    // Write unaligned doorbells, which may also be reported
    void'(model.expect_record(ERR_BAR_ACCESS, host.fn, -1, -1, 0, 1));
    expect_slverr_write(14'h100A, 32'd2, 4'hF);
    void'(model.expect_record(ERR_BAR_ACCESS, host.fn, -1, -1, 0, 1));
    expect_slverr_write(14'h1009, 32'd2, 4'hF);
    wait_cycles(3000);
    expect_true(sqs[0].fetch_reads == 0,
                $sformatf("bar_access_errors: %0d fetch reads after rejected doorbells",
                          sqs[0].fetch_reads));
    foreach (held[i]) expect_true(!held[i].fetched, "bar_access_errors: entry fetched");
    host.ring(sqs[0]);
    host.wait_done();
    env.note("tests: entries fetched after a full doorbell");

    // Access registers unaligned
    expect_slverr_read(14'h0002);
    expect_slverr_read(14'h001D);
    expect_slverr_read(14'h1003);
    expect_slverr_read(14'h205A);
    expect_slverr_read(14'h3001);
    vector_data = model.msix_data[model.gq(host.fn, 5)];
    expect_slverr_write(14'h205A, 32'hFFFF_FFFF, 4'hF);
    expect_slverr_write(14'h2059, 32'hFFFF_FFFF, 4'hF);
    expect_reg(14'h2058, vector_data, "MSI-X vector 5 data after unaligned writes");
    expect_slverr_write(14'h0016, 32'h0, 4'hF);
    expect_slverr_write(14'h0015, 32'h0, 4'hF);
    expect_reg(14'h14, 32'h0046_0001, "CC after unaligned writes");
    expect_reg(14'h1C, 32'h1, "CSTS after unaligned writes");
    expect_slverr_write(14'h000E, 32'hFFFF_FFFF, 4'hF);
    expect_reg(14'h0C, 32'h0, "INTMS after an unaligned write");
    expect_slverr_write(14'h0026, 32'h0, 4'hF);
    expect_reg(14'h24, {4'd0, 12'd31, 4'd0, 12'd31}, "AQA after an unaligned write");
    env.note("tests: unaligned accesses answered SLVERR");

    host.db_pct = 50;
    for (int n = 0; n < 6; n++) host.rw(sqs[0], n % 2, 4096, 0, c);
    host.ring(sqs[0]);
    host.final_check();
  endtask

  static task fwc_case(mbo_fwc_op_e op, bit [7:0] qid, bit [15:0] size, bit [15:0] aux,
                       bit [7:0] flags, longint unsigned addr, mbo_fwc_status_e expected,
                       string what);
    mbo_fwc_req_t req = '0;
    mbo_fwc_rsp_t rsp;
    req.op = op;
    req.fn = FN_W'(host.fn);
    req.qid = qid;
    req.addr = addr;
    req.size = size;
    req.aux = aux;
    req.flags = flags;
    env.fw.fwc(req, rsp);
    if (rsp.status != expected)
      env.fail($sformatf("fwc_create_errors: %s answered %0d, expected %0d (%s)", what,
                         rsp.status, expected, expected.name()));
    else
      env.note($sformatf("tests: %s answered %s (data %h)", what, expected.name(), rsp.data));
  endtask

  static task fwc_create_errors();
    longint unsigned base = 64'h0000_0001_8000_0000;
    int last = TB_IOQ_PER_FUNC;
    int vectors = TB_QUEUES_PER_FUNC;
    bit [7:0] pc = 8'h01;
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    start_bare();
    host.load_tables();

    // Create before the enable
    fwc_case(FWC_CREATE_CQ, 0, 7, 1, pc, base, FWS_BAD_QID, "CQ 0 before enable");
    fwc_case(FWC_CREATE_CQ, 8'(last + 1), 0, 16'hFFFF, 0, base + 8, FWS_BAD_QID,
             "CQ past the last before enable");
    fwc_case(FWC_CREATE_SQ, 0, 7, 1, pc, base, FWS_BAD_QID, "SQ 0 before enable");
    fwc_case(FWC_CREATE_CQ, 1, 0, 16'hFFFF, 0, base + 8, FWS_NOT_READY,
             "CQ 1 with every field bad before enable");
    fwc_case(FWC_CREATE_SQ, 1, 0, 9, 0, base + 8, FWS_NOT_READY,
             "SQ 1 with every field bad before enable");
    fwc_case(FWC_CREATE_CQ, 1, 7, 16'hFFFF, 0, base + 8, FWS_NOT_READY,
             "CQ 1 with a bad vector, PC and base before enable");
    fwc_case(FWC_CREATE_CQ, 1, 7, 1, 0, base + 8, FWS_NOT_READY,
             "CQ 1 with PC clear before enable");
    fwc_case(FWC_CREATE_SQ, 1, 7, 9, 0, base + 8, FWS_NOT_READY,
             "SQ 1 with PC clear on an absent CQ before enable");
    fwc_case(FWC_CREATE_CQ, 1, 7, 1, pc, base, FWS_NOT_READY, "valid CQ 1 before enable");
    fwc_case(mbo_fwc_op_e'(4'd13), 1, 7, 1, pc, base, FWS_BAD_OP, "op 13 before enable");
    fwc_case(FWC_SHUTDOWN_ACK, 0, 0, 0, 0, 0, FWS_NOT_READY,
             "shutdown acknowledgement before enable");

    host.enable(0);
    host.make_frames(64);

    // Fail each CQ check in order
    fwc_case(FWC_CREATE_CQ, 0, 7, 1, pc, base, FWS_BAD_QID, "CQ 0");
    fwc_case(FWC_CREATE_CQ, 8'(last + 1), 0, 16'hFFFF, 0, base + 8, FWS_BAD_QID,
             "CQ past the last with every field bad");
    fwc_case(FWC_CREATE_CQ, 255, 7, 1, pc, base, FWS_BAD_QID, "CQ 255");
    fwc_case(FWC_CREATE_CQ, 5, 0, 16'hFFFF, 0, base + 8, FWS_BAD_SIZE,
             "CQ 5 of one entry, bad vector and PC");
    fwc_case(FWC_CREATE_CQ, 5, 7, 16'(vectors), 0, base + 8, FWS_BAD_VECTOR,
             "CQ 5 on the vector past the last, PC clear");
    fwc_case(FWC_CREATE_CQ, 5, 7, 16'(vectors - 1), 0, base, FWS_BAD_PARAM,
             "CQ 5 on the last vector, PC clear");
    fwc_case(FWC_CREATE_CQ, 5, 7, 5, pc, base + 64'h800, FWS_BAD_PARAM,
             "CQ 5 with an unaligned base");
    fwc_case(FWC_CREATE_CQ, 5, 7, 5, pc, base, FWS_OK, "CQ 5");
    fwc_case(FWC_CREATE_CQ, 5, 7, 5, 0, base, FWS_BAD_PARAM, "CQ 5 again with PC clear");
    fwc_case(FWC_CREATE_CQ, 5, 0, 5, pc, base, FWS_BAD_SIZE, "CQ 5 again of one entry");
    fwc_case(FWC_CREATE_CQ, 5, 7, 5, pc, base, FWS_QUEUE_EXISTS, "CQ 5 again");
    fwc_case(FWC_CREATE_CQ, 7, 16'hFFFF, 6, pc, base + 64'h10_0000, FWS_OK,
             "CQ 7 of 65,536 entries");

    // Fail each SQ check in order
    fwc_case(FWC_CREATE_SQ, 0, 7, 5, pc, base, FWS_BAD_QID, "SQ 0");
    fwc_case(FWC_CREATE_SQ, 8'(last + 1), 0, 9, 0, base + 8, FWS_BAD_QID,
             "SQ past the last with every field bad");
    fwc_case(FWC_CREATE_SQ, 6, 0, 9, 0, base + 8, FWS_BAD_SIZE,
             "SQ 6 of one entry, PC clear, on an absent CQ");
    fwc_case(FWC_CREATE_SQ, 6, 7, 9, 0, base + 64'h20_0000, FWS_BAD_PARAM,
             "SQ 6 with PC clear on an absent CQ");
    fwc_case(FWC_CREATE_SQ, 6, 7, 9, pc, base + 64'h20_0040, FWS_BAD_PARAM,
             "SQ 6 with an unaligned base on an absent CQ");
    fwc_case(FWC_CREATE_SQ, 6, 7, 9, pc, base + 64'h20_0000, FWS_CQ_ABSENT, "SQ 6 on CQ 9");
    fwc_case(FWC_CREATE_SQ, 6, 7, 16'(last + 1), pc, base + 64'h20_0000, FWS_CQ_ABSENT,
             "SQ 6 on a CQ ID past the last");
    fwc_case(FWC_CREATE_SQ, 6, 7, 5, pc, base + 64'h20_0000, FWS_OK, "SQ 6 on CQ 5");
    fwc_case(FWC_CREATE_SQ, 6, 7, 9, pc, base + 64'h20_0000, FWS_QUEUE_EXISTS,
             "SQ 6 again on an absent CQ");
    fwc_case(FWC_CREATE_SQ, 6, 7, 5, pc, base + 64'h20_0000, FWS_QUEUE_EXISTS, "SQ 6 again");
    fwc_case(FWC_CREATE_SQ, 8, 16'hFFFF, 7, pc, base + 64'h40_0000, FWS_OK,
             "SQ 8 of 65,536 entries on CQ 7");

    // Delete absent queues and send unknown ops
    fwc_case(FWC_DELETE_SQ, 9, 0, 0, 0, 0, FWS_QUEUE_ABSENT, "delete of absent SQ 9");
    fwc_case(FWC_DELETE_CQ, 9, 0, 0, 0, 0, FWS_QUEUE_ABSENT, "delete of absent CQ 9");
    fwc_case(FWC_DELETE_SQ, 5, 0, 0, 0, 0, FWS_QUEUE_ABSENT, "delete of SQ 5 beside CQ 5");
    fwc_case(FWC_DELETE_SQ, 6, 0, 0, 0, 0, FWS_OK, "delete of SQ 6");
    fwc_case(FWC_DELETE_SQ, 6, 0, 0, 0, 0, FWS_QUEUE_ABSENT, "second delete of SQ 6");
    fwc_case(FWC_DELETE_SQ, 8, 0, 0, 0, 0, FWS_OK, "delete of SQ 8");
    fwc_case(FWC_DELETE_CQ, 5, 0, 0, 0, 0, FWS_OK, "delete of CQ 5");
    fwc_case(FWC_DELETE_CQ, 5, 0, 0, 0, 0, FWS_QUEUE_ABSENT, "second delete of CQ 5");
    fwc_case(FWC_DELETE_CQ, 7, 0, 0, 0, 0, FWS_OK, "delete of CQ 7");
    for (int op = 13; op < 16; op++)
      fwc_case(mbo_fwc_op_e'(4'(op)), 1, 7, 1, pc, base, FWS_BAD_OP, $sformatf("op %0d", op));
    fwc_case(FWC_SHUTDOWN_ACK, 0, 0, 0, 0, 0, FWS_NOT_READY,
             "shutdown acknowledgement without a shutdown");

    // Run traffic after the failed requests
    pairs(2, 16, 16, sqs);
    for (int n = 0; n < 8; n++) host.rw(sqs[n % 2], n % 2, 4096, 0, c);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.final_check();
  endtask

  // Make the D2H job of a command longer than its length
  static task stretch(mbo_ref_cmd c, int unsigned extra);
    mbo_d2h_job job = null;
    int unsigned waited = 0;
    while (job == null && waited < 50000) begin
      @(posedge env.vif.clk);
      waited++;
      if (c.tag < 0) continue;
      if (env.d2h_port.current != null && int'(env.d2h_port.current.tag) == c.tag)
        job = env.d2h_port.current;
      foreach (env.d2h_port.active[i])
        if (int'(env.d2h_port.active[i].tag) == c.tag) job = env.d2h_port.active[i];
    end
    if (job == null || job.beat >= job.beats) begin
      env.fail($sformatf("d2h_bad_data: no D2H job caught for %s", c.name()));
      return;
    end
    job.beats += extra;
    env.note($sformatf("tests: %s tag %0d sends %0d beats for %0d bytes", c.name(), c.tag,
                       job.beats, c.length));
  endtask

  static task d2h_bad_data();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    mbo_ref_cmd stretched[$];
    int closed_tags[$];
    longint unsigned data_writes;
    longint unsigned host_writes;
    int excess[int];
    setup(env);
    pairs(1, 16, 16, sqs);
    host.db_pct = 100;
    host.rw(sqs[0], 0, 4096, 0, c);
    host.wait_done();
    host.settle();

    // Send D2H data on tags without a transfer
    closed_tags = {c.tag, (c.tag + 517) % IO_TAGS, IO_TAGS - 1, ADMIN_TAG_BASE + 37};
    data_writes = sb.data_writes;
    host_writes = env.mem.write_count;
    foreach (closed_tags[i]) begin
      mbo_d2h_job job;
      expect_true(!sb.tag_owner.exists(closed_tags[i]),
                  $sformatf("d2h_bad_data: tag %0d is owned", closed_tags[i]));
      void'(model.expect_record(ERR_D2H_CLOSED, host.fn, -1, longint'(closed_tags[i]), 1,
                                i == 0 ? 3 : 1));
      job = env.d2h_port.start(TAG_W'(closed_tags[i]), i == 0 ? 96 : 32, 1, 64'(i), 1);
      for (int t = 0; t < 5000 && !job.done; t++) @(posedge env.vif.clk);
      expect_true(job.done, $sformatf("d2h_bad_data: D2H data on tag %0d not accepted",
                                      closed_tags[i]));
    end
    wait_cycles(1500);
    expect_true(sb.data_writes == data_writes && env.mem.write_count == host_writes,
                $sformatf("d2h_bad_data: %0d host writes after D2H data on closed tags",
                          env.mem.write_count - host_writes));
    env.note("tests: D2H data on closed tags dropped");

    // Send bytes past the length of a read, a two-page read and a vendor admin read
    host.rw(sqs[0], 0, 512, 0, c);
    stretch(c, 2);
    stretched.push_back(c);
    host.wait_done();
    host.rw(sqs[0], 0, 4096, 256, c);
    stretch(c, 1);
    stretched.push_back(c);
    host.wait_done();
    begin
      longint unsigned frame;
      host.alloc_frame(frame);
      host.admin(host.make_sqe(8'hC2, 0, frame + 8, 0, 32'd4, 0, $urandom), 0, 0, c, '{frame}, 0);
      stretch(c, 1);
      stretched.push_back(c);
      host.wait_done();
    end
    foreach (stretched[i]) excess[stretched[i].tag] = 0;
    void'(model.expect_record(ERR_D2H_EXCESS, host.fn, -1, -1, stretched.size(), 4));
    host.settle();
    foreach (env.fw.err_log[i]) begin
      int tag = int'(env.fw.err_log[i].tag);
      if (env.fw.err_log[i].code != ERR_D2H_EXCESS) continue;
      if (!env.fw.err_log[i].tag_valid || !excess.exists(tag))
        env.fail($sformatf("d2h_bad_data: ERR_D2H_EXCESS with tag %0d, tag valid %0d", tag,
                           env.fw.err_log[i].tag_valid));
      else excess[tag]++;
    end
    foreach (excess[t])
      expect_true(excess[t] != 0, $sformatf("d2h_bad_data: no ERR_D2H_EXCESS for tag %0d", t));
    env.note("tests: excess D2H bytes dropped");

    for (int n = 0; n < 6; n++) host.rw(sqs[0], n % 2, 4096, two_page_offset(4096), c);
    host.final_check();
  endtask

  static task cpl_bad_tag();
    mbo_ref_sq sqs[$];
    mbo_ref_cmd c;
    mbo_dup_cpl dup;
    int free_tags[$];
    longint unsigned cqes;
    bit [31:0] value;
    int waited = 0;
    int front_tag;
    setup(env);
    pairs(2, 16, 16, sqs);
    host.db_pct = 100;
    for (int n = 0; n < 4; n++) host.rw(sqs[n % 2], n % 2, 4096, 0, c);
    host.wait_done();
    host.settle();

    // Complete free tags
    free_tags = {700, 3, IO_TAGS - 1, c.tag, ADMIN_TAG_BASE + 40};
    cqes = sb.cqe_writes;
    foreach (free_tags[i]) begin
      mbo_cpl_req_t request;
      request.tag = TAG_W'(free_tags[i]);
      request.status = 0;
      request.dw0 = $urandom;
      request.dw1 = $urandom;
      expect_true(!sb.tag_owner.exists(free_tags[i]),
                  $sformatf("cpl_bad_tag: tag %0d is owned", free_tags[i]));
      void'(model.expect_record(ERR_CPL_TAG, host.fn, -1, longint'(free_tags[i])));
      env.cpl_port.send(request);
    end
    wait_cycles(1500);
    expect_true(sb.cqe_writes == cqes,
                $sformatf("cpl_bad_tag: %0d CQEs after completions for free tags",
                          sb.cqe_writes - cqes));
    host.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value == IO_TAGS, $sformatf("cpl_bad_tag: %0d free I/O tags", value));
    host.fwc_status(STAT_ADMIN_TAGS_FREE, value);
    expect_true(value == (TB_FUNCS == 1 ? admin_tags_of(TB_FUNCS) : 2),
                $sformatf("cpl_bad_tag: %0d free admin tags", value));
    env.note("tests: completions for free tags dropped");

    // Duplicate I/O and admin completions under traffic
    dup = new(env);
    env.be.add_observer(dup);
    dup.io_left = 4;
    for (int n = 0; n < 12; n++) begin
      if (n % 3 == 0) flush(sqs[n % 2], c);
      else host.rw(sqs[n % 2], n % 2, 4096, two_page_offset(4096), c);
    end
    host.wait_done();
    dup.admin_left = 1;
    host.admin(host.make_sqe(8'h0A, 0, 0, 0, 7, 0, 0), 0,
               {16'(TB_IOQ_PER_FUNC - 1), 16'(TB_IOQ_PER_FUNC - 1)}, c);
    host.settle();
    expect_true(dup.tags.size() == 5, $sformatf("cpl_bad_tag: %0d duplicates sent",
                                                 dup.tags.size()));
    foreach (dup.tags[i]) void'(model.expect_record(ERR_CPL_TAG, host.fn, -1, longint'(dup.tags[i])));
    env.note($sformatf("tests: %0d duplicate completions sent", dup.tags.size()));

    // Complete a tag still held at the command stream
    env.be.cmd_bp_pct = 100;
    flush(sqs[0], c);
    while (!env.vif.cmd_valid && waited < 20000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    expect_true(env.vif.cmd_valid === 1'b1, "cpl_bad_tag: no command offered");
    front_tag = int'(env.vif.cmd.tag);
    begin
      mbo_cpl_req_t request;
      request.tag = TAG_W'(front_tag);
      request.status = 0;
      request.dw0 = 0;
      request.dw1 = 0;
      void'(model.expect_record(ERR_CPL_TAG, host.fn, -1, longint'(front_tag)));
      env.cpl_port.send(request);
    end
    wait_cycles(1500);
    expect_true(c.cqes == 0 && !c.consumed,
                "cpl_bad_tag: CQE for a command still at the command stream");
    expect_true(env.vif.cmd_valid === 1'b1 && int'(env.vif.cmd.tag) == front_tag,
                "cpl_bad_tag: the held command changed");
    env.be.cmd_bp_pct = 0;
    env.note($sformatf("tests: completion for front-end tag %0d dropped", front_tag));

    for (int n = 0; n < 8; n++) host.rw(sqs[n % 2], n % 2, 4096, 0, c);
    foreach (sqs[i]) host.ring(sqs[i]);
    host.final_check();
  endtask

  static task cqe_msix_write_errors();
    mbo_ref_sq sqs[$];
    mbo_ref_sq quiet;
    mbo_ref_sq signaled;
    mbo_ref_cmd c;
    mbo_ref_cq cq;
    int g;
    int prior;
    bit [31:0] value;
    longint unsigned addr;
    bit tag_seen = 0;
    setup(env);
    pairs(1, 16, 16, sqs);
    host.create_cq(2, 8, 2, 0);
    host.create_sq(2, 8, 2, 0, quiet);
    host.create_pair(3, 16, 16, signaled);
    host.db_pct = 100;
    g = model.gq(host.fn, 2);
    host.set_consuming(g, 0);
    cq = model.cqs[g];

    // Fail the CQE write of CQ 2, which has interrupts off
    env.mem.add_error(cq.base, cq.base + 16, 1, 1, error_resp);
    void'(model.expect_record(ERR_CQE_WRITE, host.fn));
    prior = count_records(ERR_CQE_WRITE);
    flush(quiet, c);
    wait_record(ERR_CQE_WRITE, prior, "cqe_msix_write_errors");
    foreach (env.fw.err_log[i])
      if (env.fw.err_log[i].code == ERR_CQE_WRITE && env.fw.err_log[i].tag_valid &&
          int'(env.fw.err_log[i].tag) == c.tag)
        tag_seen = 1;
    expect_true(tag_seen, $sformatf("cqe_msix_write_errors: ERR_CQE_WRITE without tag %0d", c.tag));
    expect_true(c.cqes == 1, $sformatf("cqe_msix_write_errors: %0d CQE writes", c.cqes));
    c.consumed = 1;
    model.retire(c);
    host.settle();
    host.fwc_status(STAT_IO_TAGS_FREE, value);
    expect_true(value == IO_TAGS,
                $sformatf("cqe_msix_write_errors: %0d free I/O tags after the failed CQE", value));
    env.note($sformatf("tests: failed CQE of tag %0d reported and freed", c.tag));
    for (int n = 0; n < 6; n++) host.rw(n % 2 == 0 ? sqs[0] : signaled, n % 2, 4096, 0, c);
    host.wait_done();
    host.settle();

    // Fail one MSI-X message of vector 3
    addr = model.msix_addr[model.gq(host.fn, 3)];
    env.mem.add_error(addr, addr + 4, 1, 1, error_resp);
    void'(model.expect_record(ERR_MSIX_WRITE, host.fn));
    prior = count_records(ERR_MSIX_WRITE);
    flush(signaled, c);
    wait_record(ERR_MSIX_WRITE, prior, "cqe_msix_write_errors");
    host.wait_done();
    env.note("tests: failed MSI-X write reported");

    for (int n = 0; n < 8; n++) host.rw(n % 2 == 0 ? sqs[0] : signaled, n % 2, 4096, 0, c);
    host.ring(sqs[0]);
    host.ring(signaled);
    host.final_check();
  endtask

  static task rr_fairness();
    mbo_ref_sq sqs[$];
    mbo_fetch_log log;
    int queues = 16;
    int unsigned per_queue = 96;
    int first;
    int start = -1;
    int stop = -1;
    int seen[int];
    int unsigned fetched[int];
    int granted[int];
    int last_at[int];
    int between[int];
    int worst_gap = 0;
    int low = 1 << 30;
    int high = 0;
    setup(env, 0, 64);
    env.be.min_service = 1;
    env.be.max_service = 30;
    pairs(queues, 256, 256, sqs);
    log = new(model);
    env.mem.add_observer(log);
    host.db_pct = 0;

    // Saturate every SQ, then ring all tails together
    foreach (sqs[i]) begin
      for (int unsigned n = 0; n < per_queue; n++) begin
        mbo_ref_cmd c;
        flush(sqs[i], c);
      end
    end
    first = log.qids.size();
    foreach (sqs[i]) host.ring(sqs[i]);
    host.wait_done();
    env.note($sformatf("tests: %0d fetch reads for %0d entries", log.qids.size() - first,
                       queues * per_queue));

    // Find the window from the last queue's first claim to the first queue's last claim
    for (int k = first; k < log.qids.size(); k++) begin
      int q = log.qids[k];
      if (q <= 0) continue;
      if (!seen.exists(q)) begin
        seen[q] = 1;
        if (seen.size() == queues) start = k;
      end
      fetched[q] = (fetched.exists(q) ? fetched[q] : 0) + log.entries[k];
      if (fetched[q] == per_queue && stop < 0) stop = k;
    end
    expect_true(start >= 0 && stop > start,
                $sformatf("rr_fairness: no window with every queue busy (%0d to %0d)", start,
                          stop));

    // Check that no other queue is claimed twice between two claims of one queue
    for (int k = start; k <= stop && start >= 0; k++) begin
      int q = log.qids[k];
      if (q <= 0) continue;
      granted[q] = (granted.exists(q) ? granted[q] : 0) + 1;
      if (last_at.exists(q)) begin
        int others = 0;
        between.delete();
        for (int j = last_at[q] + 1; j < k; j++) begin
          if (log.qids[j] <= 0) continue;
          between[log.qids[j]] = (between.exists(log.qids[j]) ? between[log.qids[j]] : 0) + 1;
          others++;
        end
        if (others > worst_gap) worst_gap = others;
        if (others > queues - 1)
          env.fail($sformatf("rr_fairness: SQ %0d waited %0d claims of others (cycles %0d to %0d)",
                             q, others, log.cycles[last_at[q]], log.cycles[k]));
        foreach (between[p])
          if (between[p] > 1)
            env.fail($sformatf("rr_fairness: SQ %0d claimed %0d times between two claims of SQ %0d (cycles %0d to %0d)",
                               p, between[p], q, log.cycles[last_at[q]], log.cycles[k]));
      end
      last_at[q] = k;
    end
    foreach (granted[q]) begin
      if (granted[q] < low) low = granted[q];
      if (granted[q] > high) high = granted[q];
    end
    expect_true(granted.size() == queues && high - low <= 1,
                $sformatf("rr_fairness: %0d queues claimed between %0d and %0d times",
                          granted.size(), low, high));
    env.note($sformatf("tests: window of %0d claims, %0d to %0d per queue, longest wait %0d",
                       stop - start + 1, low, high, worst_gap));
    host.final_check();
  endtask
endclass

// NVMe host driver

typedef class mbo_host_driver;

// Command that replaces a reaped one on an SQ kept at a fixed depth
class mbo_refill;
  bit stop;
  bit running;
  int unsigned submitted;

  virtual task submit_one(mbo_host_driver host, mbo_ref_sq sq);
  endtask
endclass

class mbo_host_driver;
  mbo_env env;
  mbo_ref_model model;
  mbo_scoreboard sb;
  int fn = 0;

  // Host memory layout
  longint unsigned asq_base = 64'h0000_0001_0000_0000;
  longint unsigned acq_base = 64'h0000_0001_0001_0000;
  longint unsigned iocq_region = 64'h0000_0001_2000_0000;
  longint unsigned iosq_region = 64'h0000_0001_4000_0000;
  longint unsigned frame_region = 64'h0000_0002_0000_0000;
  longint unsigned msix_base = 64'h0000_0000_FEE0_0000;

  // Knobs
  int unsigned db_pct = 50;
  bit db_per_cmd = 0;
  int unsigned head_db_pct = 50;
  int unsigned poll_limit = 400000;
  int unsigned ams = 0;
  int unsigned stall_limit = 60000;

  // State
  mbo_ref_sq asq;
  mbo_ref_cq acq;
  bit [15:0] next_cid[int];
  bit consume_on[int];
  bit consumer_started[int];
  longint unsigned frame_pool[$];
  mbo_bar_op bar_ops[$];
  int unsigned consumed;
  int unsigned generation;
  bit halted;

  // Commands before this history index are all consumed
  int unsigned done_low;

  // Cycle of the response to the last blocking register access
  bit [63:0] last_response;

  // Triggered when a consumed CQE returns its frames
  event freed;

  // SQs kept at a fixed depth, by global index, and the SQ of the last consumed CQE
  mbo_refill depth_rule[int];
  int unsigned depth_target[int];
  int unsigned refills;
  mbo_ref_sq reaped;

  function new(mbo_env env, mbo_ref_model model, mbo_scoreboard sb);
    this.env = env;
    this.model = model;
    this.sb = sb;
  endfunction

  // Registers
  task reg_write(bit [13:0] addr, bit [31:0] data);
    mbo_bar_op op = env.bar.post_write(fn, addr, data);
    env.bar.wait_op(op);
    last_response = op.done_cycle;
    if (op.resp != RESP_OKAY) env.fail($sformatf("BAR write %h answered %0d", addr, op.resp));
  endtask

  task reg_read(bit [13:0] addr, output bit [31:0] data);
    mbo_bar_op op = env.bar.post_read(fn, addr);
    env.bar.wait_op(op);
    last_response = op.done_cycle;
    data = op.data;
    if (op.resp != RESP_OKAY) env.fail($sformatf("BAR read %h answered %0d", addr, op.resp));
  endtask

  function void post_reg(bit [13:0] addr, bit [31:0] data);
    bar_ops.push_back(env.bar.post_write(fn, addr, data));
  endfunction

  task fwc_status(mbo_stat_sel_e sel, output bit [31:0] value);
    mbo_fwc_req_t req = '0;
    mbo_fwc_rsp_t rsp;
    req.op = FWC_READ_STATUS;
    req.fn = FN_W'(fn);
    req.aux = 16'(sel);
    env.fw.fwc(req, rsp);
    if (rsp.status != FWS_OK) env.fail($sformatf("FWC_READ_STATUS %0d: status %0d", sel,
                                                 rsp.status));
    value = rsp.data;
  endtask

  // Data frames, spaced so that no two are adjacent
  function void make_frames(int unsigned count);
    longint unsigned page = 64'(model.page_size(fn));
    frame_pool.delete();
    for (int unsigned i = 0; i < count; i++) begin
      frame_pool.push_back(frame_region + 2 * page * i);
      env.mem.register_frames(frame_region + 2 * page * i, page);
    end
  endfunction

  task alloc_frame(output longint unsigned frame);
    bit [63:0] since = env.cycle;
    while (frame_pool.size() == 0 && env.cycle - since < 64'(poll_limit) && !halted) begin
      foreach (model.sqs[i]) ring(model.sqs[i]);
      @(freed or env.tick);
    end
    // A halted host gets scratch memory that no command uses, and submits nothing
    if (frame_pool.size() == 0 && halted) begin
      frame = 64'h00F0_0000_0000_0000;
      return;
    end
    if (frame_pool.size() == 0) begin
      env.fail("no free data frame");
      frame = frame_region;
      return;
    end
    begin
      int unsigned index = $urandom_range(0, frame_pool.size() - 1);
      frame = frame_pool[index];
      frame_pool.delete(index);
    end
  endtask

  // Entry layout
  function bit [SQE_W-1:0] make_sqe(bit [7:0] opcode, bit [31:0] nsid, longint unsigned prp1,
                                    longint unsigned prp2, bit [31:0] cdw10, bit [31:0] cdw11,
                                    bit [31:0] cdw12, bit [15:0] flags = 0);
    bit [SQE_W-1:0] sqe = '0;
    sqe[7:0] = opcode;
    sqe[15:8] = flags[7:0];
    sqe[63:32] = nsid;
    sqe[255:192] = prp1;
    sqe[319:256] = prp2;
    sqe[351:320] = cdw10;
    sqe[383:352] = cdw11;
    sqe[415:384] = cdw12;
    return sqe;
  endfunction

  function void put_sqe(longint unsigned addr, bit [SQE_W-1:0] sqe);
    byte unsigned bytes[] = new[64];
    foreach (bytes[i]) bytes[i] = sqe[8*i+:8];
    env.mem.write(addr, bytes);
  endfunction

  // Controller enable with the admin queues
  task enable(int unsigned mps = 0, int unsigned asq_size = 32, int unsigned acq_size = 32,
              int unsigned vectors = 33);
    bit [31:0] value;
    int unsigned polls = 0;
    byte unsigned zero[] = new[16 * acq_size];

    model.mps[fn] = 4'(mps);
    env.mem.register_frames(asq_base, 64'(64 * asq_size));
    env.mem.register_frames(acq_base, 64'(16 * acq_size));
    env.mem.register_frames(msix_base, 64'(16 * TB_FUNCS * TB_QUEUES_PER_FUNC));
    env.mem.write(acq_base, zero);
    reg_write(14'h24, {4'd0, 12'(acq_size - 1), 4'd0, 12'(asq_size - 1)});
    reg_write(14'h28, asq_base[31:0]);
    reg_write(14'h2C, asq_base[63:32]);
    reg_write(14'h30, acq_base[31:0]);
    reg_write(14'h34, acq_base[63:32]);
    for (int v = 0; v < vectors; v++) program_vector(v, 0);
    void'(model.expect_record(EVT_ENABLED, fn));
    reg_write(14'h14, {8'd0, 4'd4, 4'd6, 2'd0, 3'(ams), 4'(mps), 3'd0, 3'd0, 1'b1});
    do begin
      reg_read(14'h1C, value);
      polls++;
    end while (!value[0] && !value[1] && polls < 2000);
    if (!value[0] || value[1]) begin
      env.fail($sformatf("CSTS %h after enable", value));
      return;
    end
    asq = model.add_sq(fn, 0, asq_base, asq_size, 0);
    acq = model.add_cq(fn, 0, acq_base, acq_size, 0, 1);
    start_consumer(acq);
    env.note($sformatf("host: controller ready, MPS %0d", mps));
  endtask

  task program_vector(int vector, bit masked);
    longint unsigned addr = msix_base + 64'(16 * model.gq(fn, vector));
    bit [31:0] data = 32'h0000_4000 + 32'(model.gq(fn, vector));
    bit [13:0] entry = 14'h2000 + 14'(16 * vector);
    model.set_msix(fn, vector, addr, data);
    reg_write(entry, addr[31:0]);
    reg_write(entry + 4, addr[63:32]);
    reg_write(entry + 8, data);
    reg_write(entry + 12, {31'd0, masked});
  endtask

  task load_tables();
    env.fw.load_tables();
    model.load_standard_tables();
  endtask

  // The next entry of an SQ can be written without waiting for the command one ring behind
  function bit has_room(mbo_ref_sq sq);
    int unsigned index = sq.host_tail;
    if (index + 1 < sq.size) return 1;
    return sq.by_index[index+1-sq.size].consumed || model.abandoned(sq.by_index[index+1-sq.size]);
  endfunction

  // Submission
  task submit(mbo_ref_sq sq, bit [SQE_W-1:0] sqe, output mbo_ref_cmd c,
              input longint unsigned frames[$] = {});
    int unsigned index = sq.host_tail;
    int unsigned waited = 0;
    bit [15:0] cid;
    int g = model.gq(sq.fn, sq.qid);

    // Submit nothing while the controller is being disabled
    c = null;
    if (halted) return;

    // Wait until the entry one ring behind has completed
    if (index + 1 >= sq.size) begin
      int unsigned behind = index + 1 - sq.size;
      bit [63:0] since = env.cycle;
      while (!sq.by_index[behind].consumed && !model.abandoned(sq.by_index[behind]) &&
             waited < poll_limit && !halted)
      begin
        if (sq.db_tail != sq.host_tail) ring(sq);
        @(sq.moved or env.tick);
        waited = int'(env.cycle - since);
      end
      if (waited >= poll_limit) env.fail($sformatf("SQ %0d: no room after %0d cycles", sq.qid,
                                                   waited));
      if (halted) return;
    end

    if (!next_cid.exists(g)) next_cid[g] = 16'($urandom);
    cid = next_cid[g];
    next_cid[g] = cid + 1;
    sqe[31:16] = cid;
    c = model.new_cmd(sq, sqe);
    c.index = index;
    c.slot = index % sq.size;
    c.submit_cycle = env.cycle;
    c.frames = frames;
    model.plan_prps(c, env.mem);
    model.predict_data_errors(c);
    if (c.dir == DIR_H2D) begin
      c.h2d_data = new[c.length];
      foreach (c.h2d_data[i]) c.h2d_data[i] = env.mem.read_byte(model.host_addr(c, i));
    end
    sq.by_index[index] = c;
    model.register(c);
    sb.own_frames(c);
    put_sqe(sq.base + 64'(64 * c.slot), sqe);
    sq.host_tail++;
    if (db_per_cmd || mbo_chance(db_pct)) ring(sq);
  endtask

  function void ring(mbo_ref_sq sq);
    if (halted || sq.db_tail == sq.host_tail) return;
    sq.db_tail = sq.host_tail;
    post_reg(14'h1000 + 14'(8 * sq.qid), sq.db_tail % sq.size);
  endfunction

  // Consumers sleep between CQE writes, so a change of consume_on must wake them
  function void set_consuming(int g, bit on);
    consume_on[g] = on;
    if (model.cqs.exists(g)) model.cqs[g].notify();
  endfunction

  // Completion consumer of one CQ
  task start_consumer(mbo_ref_cq cq);
    int g = model.gq(cq.fn, cq.qid);
    consume_on[g] = 1;
    cq.notify();
    if (consumer_started.exists(g)) return;
    consumer_started[g] = 1;
    fork
      consume(cq);
    join_none
  endtask

  task consume(mbo_ref_cq cq);
    int g = model.gq(cq.fn, cq.qid);
    int unsigned started = generation;
    forever begin
      longint unsigned addr = cq.base + 64'(16 * cq.host_head);
      int unsigned seen = cq.writes;
      bit on = consume_on[g];
      bit [31:0] dw2 = env.mem.read32(addr + 8);
      bit [31:0] dw3 = env.mem.read32(addr + 12);
      if (generation != started) return;
      if (!on || dw3[16] != cq.host_phase) begin
        if (cq.db_head != cq.host_head && on) ring_head(cq);

        // Sleep until the next CQE write or consume_on change, then look at the next edge as
        // a polling host would
        while (cq.writes == seen && consume_on[g] == on && generation == started)
          mbo_wait::cq();
        mbo_wait::cycle();
        continue;
      end
      take_cqe(cq, dw2, dw3);
      cq.host_head = (cq.host_head + 1) % cq.size;
      if (cq.host_head == 0) cq.host_phase = !cq.host_phase;
      if (mbo_chance(head_db_pct)) ring_head(cq);

      // Submit the replacement before anything else runs, so the SQ never shows a gap
      if (reaped != null) top_up(reaped);
    end
  endtask

  function void take_cqe(mbo_ref_cq cq, bit [31:0] dw2, bit [31:0] dw3);
    mbo_ref_cmd c = model.find(cq.fn, int'(dw2[31:16]), dw3[15:0]);
    reaped = null;
    if (c == null) begin
      env.fail($sformatf("host: CQ %0d slot %0d holds SQ %0d CID %h, no outstanding command",
                         cq.qid, cq.host_head, dw2[31:16], dw3[15:0]));
      return;
    end
    if (c.cqes != 1) env.fail($sformatf("host: %s consumed with %0d CQEs seen", c.name(), c.cqes));
    c.consumed = 1;
    sb.release_frames(c);
    foreach (c.frames[i]) frame_pool.push_back(c.frames[i]);
    model.retire(c);
    consumed++;
    if (model.sqs.exists(model.gq(c.fn, c.sqid))) begin
      mbo_ref_sq sq = model.sqs[model.gq(c.fn, c.sqid)];
      sq.consumed++;
      reaped = sq;
      ->sq.moved;
    end
    ->freed;
  endfunction

  // Commands submitted and not yet reaped, the depth a host sees on one SQ
  function int unsigned outstanding_of(mbo_ref_sq sq);
    return sq.host_tail - sq.consumed;
  endfunction

  // Keep an SQ at a fixed depth. The consumer submits each replacement in the step that reaps
  // the CQE, as a host at queue depth N does.
  task keep_at(mbo_ref_sq sq, int unsigned depth, mbo_refill rule);
    int g = model.gq(sq.fn, sq.qid);
    depth_rule[g] = rule;
    depth_target[g] = depth;
    top_up(sq);
  endtask

  function void stop_keeping();
    depth_rule.delete();
    depth_target.delete();
  endfunction

  // Keep every listed SQ at a fixed depth until the rule is stopped
  task keep_depth(mbo_ref_sq sqs[$], int unsigned depth, mbo_refill rule);
    rule.stop = 0;
    rule.running = 1;
    rule.submitted = 0;
    foreach (sqs[i]) keep_at(sqs[i], depth, rule);
    fork
      begin
        while (!rule.stop) @(env.tick);
        stop_keeping();
        rule.running = 0;
      end
    join_none
  endtask

  // Stop the refills of a rule and wait until its SQs are released
  task stop_depth(mbo_refill rule);
    rule.stop = 1;
    while (rule.running) @(posedge env.vif.clk);
  endtask

  // Submit until the SQ holds its depth, stopping when the ring has no room or nothing was taken
  task top_up(mbo_ref_sq sq);
    int g = model.gq(sq.fn, sq.qid);
    while (!halted && depth_target.exists(g) && outstanding_of(sq) < depth_target[g] &&
           has_room(sq)) begin
      int unsigned tail = sq.host_tail;
      depth_rule[g].submit_one(this, sq);
      if (sq.host_tail == tail) break;
      refills++;
    end
  endtask

  // Frames of commands lost with their queues return once CSTS.RDY has cleared, because no
  // host access of the function follows until the next enable
  function void reclaim_lost();
    int unsigned count = 0;
    foreach (model.history[i]) begin
      mbo_ref_cmd c = model.history[i];
      if (c.fn != fn || !c.disable_lost || c.frames_back) continue;
      c.frames_back = 1;
      sb.release_frames(c);
      foreach (c.frames[k]) frame_pool.push_back(c.frames[k]);
      count += c.frames.size();
    end
    if (count != 0) env.note($sformatf("host: %0d frames of lost commands back in the pool", count));
    ->freed;
  endfunction

  // Consumers of queues that a disable deleted stop, so that new queues get their own
  function void forget_queues();
    generation++;
    consume_on.delete();
    consumer_started.delete();
  endfunction

  function void ring_head(mbo_ref_cq cq);
    cq.db_head = cq.host_head;
    post_reg(14'h1004 + 14'(8 * cq.qid), cq.db_head);
  endfunction

  // Admin commands
  task admin(bit [SQE_W-1:0] sqe, bit [14:0] status, bit [31:0] dw0, output mbo_ref_cmd c,
             input longint unsigned frames[$] = {}, input bit wait_done = 1);
    int unsigned waited = 0;
    submit(asq, sqe, c, frames);
    if (c.check == ERR_NONE) begin
      c.status_known = 1;
      c.status = status;
      c.dw0 = dw0;
      c.dw1 = 0;
    end
    ring(asq);
    while (wait_done && !c.consumed && waited < poll_limit) begin
      mbo_wait::cycle();
      waited++;
    end
    if (wait_done && !c.consumed)
      env.fail($sformatf("host: admin %s not completed after %0d cycles", c.name(), waited));
  endtask

  task create_cq(int qid, int unsigned size, int vector = -1, bit ien = 1,
                 longint unsigned base = 0);
    mbo_ref_cmd c;
    byte unsigned zero[];
    mbo_ref_cq cq;
    if (vector < 0) vector = qid;
    if (base == 0) base = iocq_region + 64'(qid) * 64'h10_0000;
    zero = new[16 * size];
    env.mem.register_frames(base, 64'(16 * size));
    env.mem.write(base, zero);
    admin(make_sqe(8'h05, 0, base, 0, {16'(size - 1), 16'(qid)}, {16'(vector), 14'd0, ien, 1'b1},
                   0), 0, 0, c);
    cq = model.add_cq(fn, qid, base, size, vector, ien);
    start_consumer(cq);
  endtask

  task create_sq(int qid, int unsigned size, int cqid, longint unsigned base = 0,
                 output mbo_ref_sq sq);
    mbo_ref_cmd c;
    if (base == 0) base = iosq_region + 64'(qid) * 64'h40_0000;
    env.mem.register_frames(base, 64'(64 * size));
    admin(make_sqe(8'h01, 0, base, 0, {16'(size - 1), 16'(qid)}, {16'(cqid), 13'd0, 2'd0, 1'b1},
                   0), 0, 0, c);
    sq = model.add_sq(fn, qid, base, size, cqid);
  endtask

  task create_pair(int qid, int unsigned sq_size, int unsigned cq_size, output mbo_ref_sq sq);
    create_cq(qid, cq_size);
    create_sq(qid, sq_size, qid, 0, sq);
  endtask

  task delete_sq(int qid);
    mbo_ref_cmd c;
    admin(make_sqe(8'h00, 0, 0, 0, {16'd0, 16'(qid)}, 0, 0), 0, 0, c);
    model.delete_sq(fn, qid);
  endtask

  task delete_cq(int qid);
    mbo_ref_cmd c;
    admin(make_sqe(8'h04, 0, 0, 0, {16'd0, 16'(qid)}, 0, 0), 0, 0, c);
    model.delete_cq(fn, qid);
  endtask

  // Reads and writes of whole blocks through PRP1 and PRP2
  task rw(mbo_ref_sq sq, int write, int unsigned length, int unsigned offset,
          output mbo_ref_cmd c);
    longint unsigned page = 64'(model.page_size(fn));
    longint unsigned frames[$];
    longint unsigned frame;
    longint unsigned prp1;
    longint unsigned prp2;
    bit [31:0] nsid = length % 4096 == 0 && $urandom_range(0, 1) != 0 ? 2 : 1;
    int unsigned blocks = nsid == 2 ? length / 4096 : length / 512;
    bit [63:0] slba = {32'd0, $urandom};

    alloc_frame(frame);
    frames.push_back(frame);
    prp1 = frame + 64'(offset);
    prp2 = {$urandom, $urandom} & ~64'h3;
    if (64'(offset) + 64'(length) > page) begin
      alloc_frame(frame);
      frames.push_back(frame);
      prp2 = frame;
    end
    if (write != 0) fill_random(prp1, prp2, offset, length);
    submit(sq, make_sqe(write != 0 ? 8'h01 : 8'h02, nsid, prp1, prp2, slba[31:0], slba[63:32],
                        32'(blocks - 1)), c, frames);
  endtask

  // Data pages and PRP list of one transfer. The list starts list_offset bytes into its page, a
  // random qword offset when negative. Chained list page i starts at chain_offsets[i], the last
  // offset repeating, or at a random qword offset when there is none.
  task build_prps(int unsigned length, int unsigned offset, int list_offset, int chain_offsets[$],
                  output longint unsigned prp1, output longint unsigned prp2,
                  ref longint unsigned frames[$]);
    longint unsigned page = 64'(model.page_size(fn));
    int unsigned pages = int'((64'(offset) + 64'(length) + page - 1) / page);
    longint unsigned data[$];
    longint unsigned frame;
    longint unsigned addr;
    int unsigned remaining;
    int unsigned k = 0;
    int unsigned chained = 0;

    alloc_frame(frame);
    frames.push_back(frame);
    prp1 = frame + 64'(offset);
    prp2 = {$urandom, $urandom} & ~64'h3;
    if (pages == 2) begin
      alloc_frame(frame);
      frames.push_back(frame);
      prp2 = frame;
    end
    if (pages <= 2) return;

    // Data pages first, then the list pages that name them
    for (int unsigned p = 1; p < pages; p++) begin
      alloc_frame(frame);
      frames.push_back(frame);
      data.push_back(frame);
    end
    alloc_frame(frame);
    frames.push_back(frame);
    addr = frame + 64'(list_offset >= 0 ? list_offset : 8 * $urandom_range(0, int'(page / 8) - 1));
    prp2 = addr;
    remaining = pages - 1;
    while (remaining != 0) begin
      longint unsigned page_end = (addr | (page - 1)) + 1;
      int unsigned room = int'((page_end - addr) / 8);
      if (remaining > room) begin
        longint unsigned next;
        int chain_offset = chain_offsets.size() == 0 ? -1 :
            chain_offsets[chained < chain_offsets.size() ? chained : chain_offsets.size() - 1];
        chained++;
        for (int unsigned j = 0; j + 1 < room; j++) begin
          env.mem.write64(addr + 64'(8 * j), data[k]);
          k++;
        end
        alloc_frame(frame);
        frames.push_back(frame);
        next = frame + 64'(chain_offset >= 0 ? chain_offset :
                               8 * $urandom_range(0, int'(page / 8) - 2));
        env.mem.write64(page_end - 8, next);
        remaining -= room - 1;
        addr = next;
      end else begin
        for (int unsigned j = 0; j < remaining; j++) begin
          env.mem.write64(addr + 64'(8 * j), data[k]);
          k++;
        end
        remaining = 0;
      end
    end
  endtask

  // Block read or write of any length through a PRP list
  task list_rw(mbo_ref_sq sq, int write, int unsigned length, int unsigned offset,
               int list_offset, int chain_offsets[$], output mbo_ref_cmd c);
    longint unsigned frames[$];
    longint unsigned prp1;
    longint unsigned prp2;
    bit [31:0] nsid = length % 4096 == 0 && $urandom_range(0, 1) != 0 ? 2 : 1;
    int unsigned blocks = nsid == 2 ? length / 4096 : length / 512;
    bit [63:0] slba = {32'd0, $urandom};
    build_prps(length, offset, list_offset, chain_offsets, prp1, prp2, frames);
    submit(sq, make_sqe(write != 0 ? 8'h01 : 8'h02, nsid, prp1, prp2, slba[31:0], slba[63:32],
                        32'(blocks - 1)), c, frames);
  endtask

  function void fill_random(longint unsigned prp1, longint unsigned prp2, int unsigned offset,
                            int unsigned length);
    longint unsigned page = 64'(model.page_size(fn));
    int unsigned first = int'(page) - offset;
    byte unsigned data[];
    data = new[length];
    foreach (data[i]) data[i] = 8'($urandom);
    for (int unsigned s = 0; s < length; s += 4)
      env.mem.write32(s < first ? prp1 + 64'(s) : prp2 + 64'(s - first),
                      {data[s+3], data[s+2], data[s+1], data[s]});
  endfunction

  // Progress report, and a dump of the oldest outstanding commands when nothing moves
  task monitor(int unsigned period = 20000);
    int unsigned last_consumed = 0;
    longint unsigned last_bursts = 0;
    int unsigned still = 0;
    bit dumped = 0;
    forever begin
      int unsigned outstanding = 0;
      mbo_wait::cycles(period);
      if (halted) begin
        still = 0;
        continue;
      end
      foreach (model.history[i])
        if (!model.history[i].consumed && !model.abandoned(model.history[i])) outstanding++;
      env.note($sformatf("host: %0d submitted, %0d consumed, %0d outstanding, %0d fetch reads, %0d CQEs",
                         model.history.size(), consumed, outstanding, sb.fetch_reads,
                         sb.cqe_writes));
      // Count data traffic as progress too, because one 2 MiB transfer alone needs 65536 beats
      still = consumed == last_consumed && sb.data_reads + sb.data_writes == last_bursts &&
          outstanding != 0 ? still + period : 0;
      last_consumed = consumed;
      last_bursts = sb.data_reads + sb.data_writes;
      if (still >= stall_limit && !dumped) begin
        int shown = 0;
        dumped = 1;
        env.fail($sformatf("host: no completion for %0d cycles", still));
        foreach (model.history[i]) begin
          mbo_ref_cmd c = model.history[i];
          if (c.consumed || model.abandoned(c) || shown >= 12) continue;
          shown++;
          env.note($sformatf("host: stuck %s slot %0d fetched %0d dispatched %0d tag %0d h2d %0d written %0d/%0d CQEs %0d",
                             c.name(), c.slot, c.fetched, c.dispatches, c.tag, c.h2d_checked,
                             c.written_count, c.length, c.cqes));
        end
        foreach (model.sqs[i])
          env.note($sformatf("host: SQ %0d size %0d tail %0d rung %0d fetched up to %0d", model.sqs[i].qid,
                             model.sqs[i].size, model.sqs[i].host_tail, model.sqs[i].db_tail,
                             model.sqs[i].fetch_low));
      end
    end
  endtask

  // Quiet end of a test
  task wait_done(int unsigned limit = 0);
    int unsigned waited = 0;
    if (limit == 0) limit = poll_limit;
    foreach (model.sqs[i]) ring(model.sqs[i]);
    forever begin
      bit busy = 0;
      if (done_low > model.history.size()) done_low = 0;
      while (done_low < model.history.size() && model.history[done_low].consumed) done_low++;
      for (int unsigned i = done_low; i < model.history.size(); i++) begin
        if (!model.history[i].consumed && !model.abandoned(model.history[i])) begin
          busy = 1;
          break;
        end
      end
      if (!busy || waited >= limit) break;
      mbo_wait::cycles(16);
      waited += 16;
    end
    if (waited >= limit) begin
      foreach (model.history[i]) begin
        mbo_ref_cmd c = model.history[i];
        if (!c.consumed && !model.abandoned(c))
          env.fail($sformatf("host: %s outstanding after %0d cycles (fetched %0d dispatched %0d CQEs %0d tag %0d)",
                             c.name(), limit, c.fetched, c.dispatches, c.cqes, c.tag));
      end
    end
  endtask

  // Tags return and MSI-X messages leave only at the CQE write response, which comes well after
  // the host has seen the CQE.
  task settle(int unsigned limit = 20000);
    int unsigned waited = 0;
    while (waited < limit && !(sb.writes_settled() && sb.msix_balanced())) begin
      mbo_wait::cycle();
      waited++;
    end
    if (!sb.writes_settled()) env.fail("host: host writes still without a response");
    mbo_wait::cycles(50);
    while (waited < limit && !(sb.writes_settled() && sb.msix_balanced())) begin
      mbo_wait::cycle();
      waited++;
    end
  endtask

  task final_check();
    bit [31:0] value;
    wait_done();
    foreach (model.cqs[i]) if (model.cqs[i].db_head != model.cqs[i].host_head) ring_head(model.cqs[i]);
    env.bar.wait_posted();

    settle();
    fwc_status(STAT_IO_TAGS_FREE, value);
    if (value != IO_TAGS) env.fail($sformatf("final: %0d free I/O tags, expected %0d", value,
                                             IO_TAGS));
    fwc_status(STAT_ADMIN_TAGS_FREE, value);
    if (value != (TB_FUNCS == 1 ? admin_tags_of(TB_FUNCS) : ADMIN_TAGS_PER_VF))
      env.fail($sformatf("final: %0d free admin tags", value));
    reg_read(14'h1C, value);
    if (!value[0] || value[1]) env.fail($sformatf("final: CSTS %h", value));
    foreach (bar_ops[i])
      if (bar_ops[i].done && bar_ops[i].resp != RESP_OKAY)
        env.fail($sformatf("BAR write %h answered %0d", bar_ops[i].addr, bar_ops[i].resp));
    fwc_status(STAT_ERR_OVERFLOW, value);
    sb.check_commands();
    sb.check_records(value);
    sb.check_msix();
    env.note($sformatf("host: %0d commands, %0d fetch reads, %0d data reads, %0d data writes (%0d full bursts), %0d CQEs",
                       model.history.size(), sb.fetch_reads, sb.data_reads, sb.data_writes,
                       sb.full_bursts, sb.cqe_writes));
  endtask
endclass

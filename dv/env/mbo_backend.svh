// Flash back end model

typedef class mbo_h2d_data;

class mbo_be_observer;
  virtual function void command(mbo_cmd_t c);
  endfunction

  virtual function void h2d_done(mbo_cmd_t c, byte unsigned data[], bit error_flag);
  endfunction

  // Beat detail of the H2D data that h2d_done or h2d_cut reports next
  virtual function void h2d_detail(mbo_h2d_data done);
  endfunction

  // H2D data of a command that the back end completed early, accepted and discarded
  virtual function void h2d_cut(mbo_cmd_t c, mbo_h2d_data done);
  endfunction

  virtual function void status_for(mbo_cmd_t c, ref bit [14:0] status, ref bit [31:0] dw0,
                                   ref bit [31:0] dw1);
  endfunction

  // Called for every request accepted on the completion port, firmware ones included
  virtual function void completion_sent(mbo_cpl_req_t request);
  endfunction
endclass

class mbo_be_cmd;
  mbo_cmd_t cmd;
  mbo_dir_e dir;
  bit service_done;
  bit data_done;
  bit early;
  bit closed;
  int unsigned early_beats;
  bit [63:0] accept_cycle;
endclass

class mbo_h2d_data;
  bit [TAG_W-1:0] tag;
  byte unsigned data[];
  bit error_flag;
  int error_beat = -1;
  int unsigned error_beats;
  int unsigned beats;
  bit [63:0] last_cycle;
endclass

class mbo_backend;
  mbo_env env;
  virtual mbo_tb_if vif;

  // Knobs
  int unsigned min_service = 20;
  int unsigned max_service = 200;
  int unsigned cmd_bp_pct = 0;
  int unsigned h2d_bp_pct = 0;
  int unsigned max_packet_beats = 16;
  mbo_dir_e io_dir[256];

  // Commands completed at once, by {fn, qid, CID}, and the tags whose H2D beats are discarded.
  // An early completion can wait a few cycles after the handshake, or for some H2D beats.
  bit early_key[bit [28:0]];
  int unsigned early_delay[bit [28:0]];
  int unsigned early_beats[bit [28:0]];
  mbo_be_cmd h2d_discard[int unsigned];

  // Completion requests kept back while set, until release_completions
  bit hold_completions = 0;
  mbo_cpl_req_t held[$];

  mbo_be_observer observers[$];

  // Commands in service, by tag
  mbo_be_cmd in_flight[int unsigned];
  mbo_be_cmd service_wheel[longint unsigned][$];
  mbo_h2d_data h2d_early[int unsigned];

  // H2D assembly
  bit h2d_busy;
  bit [TAG_W-1:0] h2d_tag;
  logic [HDATA_W-1:0] h2d_beats[$];
  int unsigned h2d_bytes;
  bit h2d_error;
  int h2d_error_beat;
  int unsigned h2d_error_beats;

  // First cycle of the beat offered on the command stream
  mbo_offer_tracker cmd_offer = new;

  // Next outputs
  bit cmd_ready;
  bit h2d_ready;

  // Statistics
  longint unsigned commands;
  longint unsigned completions;

  function new(mbo_env env, virtual mbo_tb_if vif);
    this.env = env;
    this.vif = vif;
    foreach (io_dir[i]) io_dir[i] = DIR_NONE;
  endfunction

  function void add_observer(mbo_be_observer observer);
    observers.push_back(observer);
  endfunction

  function bit idle();
    return in_flight.size() == 0 && !h2d_busy && h2d_discard.size() == 0;
  endfunction

  // Command stream
  function void accept_cmd();
    mbo_be_cmd entry = new;
    int unsigned tag;
    entry.cmd = vif.cmd;
    entry.accept_cycle = env.cycle;
    tag = int'(entry.cmd.tag);
    entry.dir = io_dir[entry.cmd.sqe[7:0]];
    commands++;

    if (tag >= IO_TAGS) env.fail($sformatf("command stream carries tag %0d outside the I/O pool",
                                           tag));
    if (in_flight.exists(tag)) env.fail($sformatf("command stream reuses tag %0d before its completion",
                                                  tag));
    in_flight[tag] = entry;
    foreach (observers[i]) observers[i].command(entry.cmd);

    if (h2d_early.exists(tag)) begin
      mbo_h2d_data early = h2d_early[tag];
      h2d_early.delete(tag);
      if (h2d_discard.exists(tag)) begin
        h2d_discard.delete(tag);
        entry.data_done = 1;
        foreach (observers[i]) observers[i].h2d_cut(entry.cmd, early);
      end else begin
        h2d_matched(entry, early);
      end
    end

    // Complete a chosen command at once and let its H2D data go
    if (early_key.exists({entry.cmd.fn, entry.cmd.qid, entry.cmd.sqe[31:16]})) begin
      bit [28:0] key = {entry.cmd.fn, entry.cmd.qid, entry.cmd.sqe[31:16]};
      int unsigned delay = early_delay.exists(key) ? early_delay[key] : 0;
      int unsigned beats = early_beats.exists(key) ? early_beats[key] : 0;
      early_key.delete(key);
      early_delay.delete(key);
      early_beats.delete(key);
      entry.early = 1;
      if (entry.dir == DIR_H2D && !entry.data_done) h2d_discard[tag] = entry;

      // Wait for the chosen beat unless it has already been accepted
      if (beats != 0 && entry.dir == DIR_H2D && !entry.data_done &&
          !(h2d_busy && int'(h2d_tag) == tag && h2d_beats.size() >= beats)) begin
        entry.early_beats = beats;
        return;
      end
      service_wheel[env.cycle + 1 + 64'(delay)].push_back(entry);
      return;
    end
    service_wheel[env.cycle + 64'($urandom_range(min_service, max_service))].push_back(entry);
  endfunction

  // Disable of a function: the H2D data of its commands in service is cut short and discarded
  function void close_function(int fn);
    foreach (in_flight[t]) begin
      mbo_be_cmd entry = in_flight[t];
      if (int'(entry.cmd.fn) != fn) continue;
      entry.closed = 1;
      if (entry.dir == DIR_H2D && !entry.data_done && entry.cmd.length != 0) h2d_discard[t] = entry;
    end

    // Commands whose service time is over and that only wait for H2D data complete now
    foreach (h2d_discard[t])
      if (h2d_discard[t].closed && h2d_discard[t].service_done && in_flight.exists(t))
        complete(h2d_discard[t]);
  endfunction

  // A command handed over after its function's disable began is closed like those in service
  function void close_late(int unsigned tag);
    mbo_be_cmd entry;
    if (!in_flight.exists(tag)) return;
    entry = in_flight[tag];
    entry.closed = 1;
    if (entry.dir == DIR_H2D && !entry.data_done && entry.cmd.length != 0) h2d_discard[tag] = entry;
  endfunction

  function void complete_early(int fn, int qid, bit [15:0] cid, int unsigned delay = 0,
                              int unsigned after_beats = 0);
    early_key[{FN_W'(fn), QID_W'(qid), cid}] = 1;
    early_delay[{FN_W'(fn), QID_W'(qid), cid}] = delay;
    early_beats[{FN_W'(fn), QID_W'(qid), cid}] = after_beats;
  endfunction

  // Service time elapsed
  function void service_done(mbo_be_cmd entry);
    entry.service_done = 1;
    if (entry.early || (entry.closed && entry.dir == DIR_H2D)) begin
      complete(entry);
      return;
    end
    case (entry.dir)
      DIR_D2H: begin
        if (entry.cmd.length == 0) begin
          complete(entry);
        end else begin
          bit [SQE_W-1:0] sqe = entry.cmd.sqe;
          void'(env.d2h_port.start(entry.cmd.tag, int'(entry.cmd.length), mbo_sqe_dword(sqe, 1),
                                   {mbo_sqe_dword(sqe, 11), mbo_sqe_dword(sqe, 10)}, 0));
        end
      end
      DIR_H2D: if (entry.data_done || entry.cmd.length == 0) complete(entry);
      default: complete(entry);
    endcase
  endfunction

  function void d2h_done(mbo_d2h_job job);
    if (!in_flight.exists(int'(job.tag))) begin
      env.fail($sformatf("D2H data finished for tag %0d that is not in service", job.tag));
      return;
    end
    complete(in_flight[int'(job.tag)]);
  endfunction

  // Completion request
  function void complete(mbo_be_cmd entry);
    bit [14:0] status = 0;
    bit [31:0] dw0 = 0;
    bit [31:0] dw1 = 0;
    mbo_cpl_req_t request;
    foreach (observers[i]) observers[i].status_for(entry.cmd, status, dw0, dw1);
    request.tag = entry.cmd.tag;
    request.status = status;
    request.dw0 = dw0;
    request.dw1 = dw1;
    in_flight.delete(int'(entry.cmd.tag));
    completions++;
    if (hold_completions) held.push_back(request);
    else env.cpl_port.send(request);
  endfunction

  // Send the kept completions in the order they were due, and no longer keep any
  function void release_completions();
    hold_completions = 0;
    foreach (held[i]) env.cpl_port.send(held[i]);
    held.delete();
  endfunction

  function void completion_sent(mbo_cpl_req_t request);
    foreach (observers[i]) observers[i].completion_sent(request);
  endfunction

  // H2D stream
  function void accept_h2d();
    bit [TAG_W-1:0] tag = vif.h2d_tid;
    logic [HSTRB_W-1:0] keep = vif.h2d_tkeep;
    int unsigned kept = 0;

    if (h2d_busy && tag != h2d_tag)
      env.fail($sformatf("H2D beat of tag %0d inside the data of tag %0d", tag, h2d_tag));
    if (!h2d_busy) begin
      h2d_busy = 1;
      h2d_tag = tag;
      h2d_bytes = 0;
      h2d_error = 0;
      h2d_error_beat = -1;
      h2d_error_beats = 0;
      h2d_beats.delete();
    end

    // Only the last beat may keep fewer bytes, and then the low ones
    while (kept < 32 && keep[kept]) kept++;
    if (kept == 0 || (kept < 32 && (keep >> kept) != 0) || (!vif.h2d_tlast && kept != 32))
      env.fail($sformatf("H2D tag %0d: tkeep %h on a %s beat", tag, keep,
                         vif.h2d_tlast ? "last" : "middle"));
    if (vif.h2d_tuser && !h2d_error) h2d_error_beat = h2d_beats.size();
    if (vif.h2d_tuser) h2d_error_beats++;
    h2d_beats.push_back(vif.h2d_tdata);
    h2d_bytes += kept;
    h2d_error |= vif.h2d_tuser;

    // Send an early completion that waits for this beat
    if (in_flight.exists(int'(tag)) && in_flight[int'(tag)].early_beats != 0 &&
        h2d_beats.size() == in_flight[int'(tag)].early_beats)
      complete(in_flight[int'(tag)]);
    if (vif.h2d_tlast) h2d_finish();
  endfunction

  function void h2d_finish();
    mbo_h2d_data done = new;
    done.tag = h2d_tag;
    done.error_flag = h2d_error;
    done.error_beat = h2d_error_beat;
    done.error_beats = h2d_error_beats;
    done.beats = h2d_beats.size();
    done.last_cycle = env.cycle;
    done.data = new[h2d_bytes];
    foreach (done.data[i]) done.data[i] = h2d_beats[i/32][8*(i%32)+:8];
    h2d_beats.delete();
    h2d_busy = 0;

    if (h2d_discard.exists(int'(h2d_tag))) begin
      mbo_be_cmd entry = h2d_discard[int'(h2d_tag)];
      h2d_discard.delete(int'(h2d_tag));
      foreach (observers[i]) observers[i].h2d_cut(entry.cmd, done);

      // The data ended before the beat an early completion waited for
      if (entry.early_beats != 0 && in_flight.exists(int'(h2d_tag)) &&
          in_flight[int'(h2d_tag)] == entry)
        complete(entry);
    end else if (int'(h2d_tag) >= IO_TAGS) begin
      env.fw.h2d_done(done);
    end else if (in_flight.exists(int'(h2d_tag))) begin
      h2d_matched(in_flight[int'(h2d_tag)], done);
    end else begin
      if (h2d_early.exists(int'(h2d_tag)))
        env.fail($sformatf("H2D data of tag %0d arrived twice before its command", h2d_tag));
      h2d_early[int'(h2d_tag)] = done;
    end
  endfunction

  function void h2d_matched(mbo_be_cmd entry, mbo_h2d_data done);
    if (entry.dir != DIR_H2D || entry.data_done)
      env.fail($sformatf("H2D data for tag %0d, which expects none", entry.cmd.tag));
    if (done.data.size() != int'(entry.cmd.length))
      env.fail($sformatf("H2D data for tag %0d carries %0d bytes, command length %0d",
                         entry.cmd.tag, done.data.size(), entry.cmd.length));
    entry.data_done = 1;
    foreach (observers[i]) observers[i].h2d_detail(done);
    foreach (observers[i]) observers[i].h2d_done(entry.cmd, done.data, done.error_flag);
    if (entry.service_done && !entry.early) complete(entry);
  endfunction

  // Per-cycle update before the edge
  function void sample();
    cmd_offer.update(vif.cmd_valid, cmd_ready, env.cycle);
    if (vif.cmd_valid && cmd_ready) accept_cmd();
    if (vif.h2d_tvalid && h2d_ready) accept_h2d();
    if (service_wheel.exists(env.cycle)) begin
      foreach (service_wheel[env.cycle][i]) service_done(service_wheel[env.cycle][i]);
      service_wheel.delete(env.cycle);
    end
    cmd_ready = !mbo_chance(cmd_bp_pct);
    h2d_ready = !mbo_chance(h2d_bp_pct);
  endfunction

  // Outputs after the edge
  function void drive();
    vif.cmd_ready <= cmd_ready;
    vif.h2d_tready <= h2d_ready;
  endfunction

  function void reset();
    in_flight.delete();
    held.delete();
    service_wheel.delete();
    h2d_early.delete();
    h2d_discard.delete();
    early_key.delete();
    early_delay.delete();
    early_beats.delete();
    h2d_beats.delete();
    h2d_busy = 0;
    cmd_offer.reset();
    cmd_ready = 0;
    h2d_ready = 0;
  endfunction
endclass

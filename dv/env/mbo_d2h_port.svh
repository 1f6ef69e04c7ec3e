// D2H stream driver

class mbo_d2h_job;
  bit [TAG_W-1:0] tag;
  int unsigned length;
  bit [31:0] nsid;
  bit [63:0] slba;
  bit admin;
  int unsigned beats;
  int unsigned beat;
  bit done;
  bit [63:0] done_cycle;
endclass

class mbo_d2h_port;
  mbo_env env;
  virtual mbo_tb_if vif;

  // Knobs
  int unsigned gap_pct = 0;
  bit interleave = 1;

  // Tags with data under way at once, from the start of their first packet to their last beat
  // (0 for no limit), and the most seen
  int unsigned max_open_tags = 0;
  int unsigned peak_open_tags;

  mbo_d2h_job active[$];
  mbo_d2h_job current;
  int unsigned packet_left;
  bit presenting;
  logic [HDATA_W-1:0] data;
  bit last;
  longint unsigned beats_sent;

  function new(mbo_env env, virtual mbo_tb_if vif);
    this.env = env;
    this.vif = vif;
  endfunction

  function mbo_d2h_job start(bit [TAG_W-1:0] tag, int unsigned length, bit [31:0] nsid,
                             bit [63:0] slba, bit admin);
    mbo_d2h_job job = new;
    job.tag = tag;
    job.length = length;
    job.nsid = nsid;
    job.slba = slba;
    job.admin = admin;
    job.beats = (length + 31) / 32;
    active.push_back(job);
    return job;
  endfunction

  function bit idle();
    return active.size() == 0 && current == null;
  endfunction

  // Fill bytes past the command length with noise, because the block must ignore them.
  function void build_beat();
    for (int unsigned k = 0; k < 32; k++) begin
      int unsigned offset = 32 * current.beat + k;
      data[8*k+:8] = offset < current.length ? mbo_d2h_byte(current.nsid, current.slba, offset) :
          8'($urandom);
    end
    last = packet_left == 1;
  endfunction

  // Per-cycle update before the edge
  function void sample();
    if (presenting && vif.d2h_tready) begin
      presenting = 0;
      beats_sent++;
      current.beat++;
      packet_left--;
      if (current.beat == current.beats) begin
        current.done = 1;
        current.done_cycle = env.cycle;
        if (current.admin) env.fw.d2h_done(current);
        else env.be.d2h_done(current);
        current = null;
      end else if (packet_left == 0) begin
        if (interleave) active.push_back(current);
        else active.push_front(current);
        current = null;
      end
    end

    // Packets of different tags interleave only at TLAST
    if (current == null && active.size() != 0) begin
      int unsigned index = interleave ? $urandom_range(0, active.size() - 1) : 0;
      int unsigned limit = env.be.max_packet_beats == 0 ? 1 : env.be.max_packet_beats;
      if (max_open_tags != 0) index = pick_open(index);
      current = active[index];
      active.delete(index);
      packet_left = $urandom_range(1, limit);
      if (packet_left > current.beats - current.beat) packet_left = current.beats - current.beat;
    end
    if (current != null && !presenting && !mbo_chance(gap_pct)) begin
      build_beat();
      presenting = 1;
    end
  endfunction

  // Keep to started tags while the open limit is reached, else count the new one
  function int unsigned pick_open(int unsigned index);
    int unsigned open = 0;
    int unsigned started[$];
    foreach (active[i]) begin
      if (active[i].beat != 0) begin
        open++;
        started.push_back(i);
      end
    end
    if (active[index].beat != 0 || open < max_open_tags) begin
      if (active[index].beat == 0) open++;
      if (open > peak_open_tags) peak_open_tags = open;
      return index;
    end
    return started[$urandom_range(0, started.size() - 1)];
  endfunction

  // Outputs after the edge
  function void drive();
    vif.d2h_tvalid <= presenting;
    if (presenting) begin
      vif.d2h_tdata <= data;
      vif.d2h_tlast <= last;
      vif.d2h_tid <= current.tag;
    end
  endfunction

  function void reset();
    active.delete();
    current = null;
    presenting = 0;
  endfunction
endclass

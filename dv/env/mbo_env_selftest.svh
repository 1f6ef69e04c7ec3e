// Environment self-test

`ifdef MBO_TB_NO_DUT

// Device side of every port, played by the testbench in the build without the DUT
class mbo_selftest_device;
  mbo_env env;
  virtual mbo_tb_if vif;

  // Host manager
  mbo_ax_t ar_queue[$];
  mbo_ax_t aw_queue[$];
  mbo_w_t w_queue[$];
  int unsigned r_beats_seen[64];
  mbo_ax_t r_expect[64][$];
  byte unsigned shadow[longint unsigned];
  int unsigned b_seen;
  int unsigned r_done;
  int unsigned r_slverr;
  int unsigned r_mismatch;
  bit [63:0] last_r_id;
  int unsigned r_id_switches;

  // BAR0 subordinate
  bit [31:0] regs[4096];
  bit bar_aw_held;
  bit bar_w_held;
  bit [13:0] bar_aw_addr;
  bit [31:0] bar_w_data;
  bit bar_b_pending;
  bit bar_r_pending;
  bit [31:0] bar_r_data;

  // Streams and firmware ports
  mbo_cmd_t cmd_queue[$];
  logic [HDATA_W-1:0] h2d_data[$];
  logic [HSTRB_W-1:0] h2d_keep[$];
  bit h2d_last[$];
  bit [TAG_W-1:0] h2d_tag[$];
  mbo_mbx_t mbx_queue[$];
  mbo_err_rec_t err_queue[$];
  mbo_cpl_req_t completions[$];
  int unsigned d2h_bytes[int unsigned];
  int unsigned d2h_mismatch;
  bit d2h_in_packet;
  bit [TAG_W-1:0] d2h_packet_tag;
  int unsigned fwc_requests;
  int unsigned fwc_delay;
  bit fwc_rsp_pending;

  function new(mbo_env env);
    this.env = env;
    this.vif = env.vif;
  endfunction

  // Host writes and reads issued by the device
  function void host_write(bit [5:0] id, longint unsigned addr, int unsigned beats);
    mbo_ax_t aw = '0;
    longint unsigned base = addr & ~64'h1F;
    aw.id = id;
    aw.addr = addr;
    aw.len = 8'(beats - 1);
    aw_queue.push_back(aw);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      mbo_w_t w = '0;
      for (int unsigned k = 0; k < 32; k++) begin
        longint unsigned byte_addr = base + 64'(32 * beat + k);
        if (byte_addr >= addr && $urandom_range(0, 3) != 0) begin
          w.strb[k] = 1;
          w.data[8*k+:8] = 8'($urandom);
          shadow[byte_addr] = w.data[8*k+:8];
        end
      end
      if (beat == 0) begin
        w.strb[addr[4:0]] = 1;
        shadow[addr] = w.data[8*addr[4:0]+:8];
      end
      w.last = beat == beats - 1;
      w_queue.push_back(w);
    end
  endfunction

  function void host_read(bit [5:0] id, longint unsigned addr, int unsigned beats);
    mbo_ax_t ar = '0;
    ar.id = id;
    ar.addr = addr;
    ar.len = 8'(beats - 1);
    ar_queue.push_back(ar);
    r_expect[id].push_back(ar);
  endfunction

  function byte unsigned expected_byte(longint unsigned addr);
    return shadow.exists(addr) ? shadow[addr] : mbo_mem_pattern(addr);
  endfunction

  // Per-cycle update before the edge
  function void sample();
    if (vif.m_axi_arvalid && vif.m_axi_arready) void'(ar_queue.pop_front());
    if (vif.m_axi_awvalid && vif.m_axi_awready) void'(aw_queue.pop_front());
    if (vif.m_axi_wvalid && vif.m_axi_wready) void'(w_queue.pop_front());
    if (vif.m_axi_bvalid) b_seen++;
    if (vif.m_axi_rvalid) check_r_beat();

    // BAR0 register file
    if (vif.s_axil_awvalid && vif.s_axil_awready) begin
      bar_aw_held = 1;
      bar_aw_addr = vif.s_axil_awaddr;
    end
    if (vif.s_axil_wvalid && vif.s_axil_wready) begin
      bar_w_held = 1;
      bar_w_data = vif.s_axil_wdata;
    end
    if (vif.s_axil_bvalid && vif.s_axil_bready) bar_b_pending = 0;
    if (bar_aw_held && bar_w_held && !bar_b_pending) begin
      regs[bar_aw_addr[13:2]] = bar_w_data;
      bar_aw_held = 0;
      bar_w_held = 0;
      bar_b_pending = 1;
    end
    if (vif.s_axil_rvalid && vif.s_axil_rready) bar_r_pending = 0;
    if (vif.s_axil_arvalid && vif.s_axil_arready) begin
      bar_r_pending = 1;
      bar_r_data = regs[vif.s_axil_araddr[13:2]];
    end

    // Streams
    if (vif.cmd_valid && vif.cmd_ready) void'(cmd_queue.pop_front());
    if (vif.h2d_tvalid && vif.h2d_tready) begin
      void'(h2d_data.pop_front());
      void'(h2d_keep.pop_front());
      void'(h2d_last.pop_front());
      void'(h2d_tag.pop_front());
    end
    if (vif.mbx_valid && vif.mbx_ready) void'(mbx_queue.pop_front());
    if (vif.err_valid && vif.err_ready) void'(err_queue.pop_front());
    if (vif.cpl_req_valid) completions.push_back(vif.cpl_req);
    if (vif.d2h_tvalid && vif.d2h_tready) check_d2h_beat();

    // Control port answers every request with FWS_OK after a short delay
    if (vif.fwc_rsp_valid && vif.fwc_rsp_ready) fwc_rsp_pending = 0;
    if (vif.fwc_req_valid && vif.fwc_req_ready) begin
      fwc_requests++;
      fwc_delay = $urandom_range(1, 3);
    end
    if (fwc_delay != 0 && !fwc_rsp_pending) begin
      fwc_delay--;
      if (fwc_delay == 0) fwc_rsp_pending = 1;
    end
  endfunction

  function void check_r_beat();
    bit [5:0] id = vif.m_axi_rid;
    mbo_ax_t ar;
    int unsigned beat;
    if (r_expect[id].size() == 0) begin
      env.fail($sformatf("selftest: R beat for id %0d without a read", id));
      return;
    end
    if (64'(id) != last_r_id) r_id_switches++;
    last_r_id = 64'(id);
    ar = r_expect[id][0];
    beat = r_beats_seen[id];
    if (vif.m_axi_rresp != RESP_OKAY) begin
      r_slverr++;
    end else begin
      for (int unsigned k = 0; k < 32; k++) begin
        longint unsigned byte_addr = ar.addr + 64'(32 * beat + k);
        if (vif.m_axi_rdata[8*k+:8] != expected_byte(byte_addr)) r_mismatch++;
      end
    end
    if (vif.m_axi_rlast != (beat == int'(ar.len)))
      env.fail($sformatf("selftest: RLAST %0d on beat %0d of id %0d", vif.m_axi_rlast, beat, id));
    r_beats_seen[id]++;
    if (beat == int'(ar.len)) begin
      void'(r_expect[id].pop_front());
      r_beats_seen[id] = 0;
      r_done++;
    end
  endfunction

  function void check_d2h_beat();
    int unsigned tag = int'(vif.d2h_tid);
    if (d2h_in_packet && vif.d2h_tid != d2h_packet_tag)
      env.fail($sformatf("selftest: D2H tag %0d inside a packet of tag %0d", tag, d2h_packet_tag));
    if (!d2h_bytes.exists(tag)) d2h_bytes[tag] = 0;
    for (int unsigned k = 0; k < 32; k++) begin
      int unsigned offset = d2h_bytes[tag] + k;
      if (vif.d2h_tdata[8*k+:8] != mbo_d2h_byte(tag >= IO_TAGS ? 0 : 1, tag >= IO_TAGS ? 0 : 64'(tag),
                                                offset) && offset < 4096)
        d2h_mismatch++;
    end
    d2h_bytes[tag] += 32;
    d2h_in_packet = !vif.d2h_tlast;
    d2h_packet_tag = vif.d2h_tid;
  endfunction

  // Outputs after the edge
  function void drive();
    vif.m_axi_arvalid <= ar_queue.size() != 0;
    if (ar_queue.size() != 0) begin
      vif.m_axi_arid <= ar_queue[0].id;
      vif.m_axi_araddr <= ar_queue[0].addr;
      vif.m_axi_arlen <= ar_queue[0].len;
    end
    vif.m_axi_arsize <= 3'd5;
    vif.m_axi_arburst <= 2'b01;
    vif.m_axi_aruser <= '0;
    vif.m_axi_awvalid <= aw_queue.size() != 0;
    if (aw_queue.size() != 0) begin
      vif.m_axi_awid <= aw_queue[0].id;
      vif.m_axi_awaddr <= aw_queue[0].addr;
      vif.m_axi_awlen <= aw_queue[0].len;
    end
    vif.m_axi_awsize <= 3'd5;
    vif.m_axi_awburst <= 2'b01;
    vif.m_axi_awuser <= '0;
    vif.m_axi_wvalid <= w_queue.size() != 0;
    if (w_queue.size() != 0) begin
      vif.m_axi_wdata <= w_queue[0].data;
      vif.m_axi_wstrb <= w_queue[0].strb;
      vif.m_axi_wlast <= w_queue[0].last;
    end
    vif.m_axi_rready <= 1'b1;
    vif.m_axi_bready <= 1'b1;

    vif.s_axil_awready <= !bar_aw_held;
    vif.s_axil_wready <= !bar_w_held;
    vif.s_axil_bvalid <= bar_b_pending;
    vif.s_axil_bresp <= RESP_OKAY;
    vif.s_axil_arready <= !bar_r_pending;
    vif.s_axil_rvalid <= bar_r_pending;
    vif.s_axil_rdata <= bar_r_data;
    vif.s_axil_rresp <= RESP_OKAY;

    vif.cmd_valid <= cmd_queue.size() != 0;
    if (cmd_queue.size() != 0) vif.cmd <= cmd_queue[0];
    vif.h2d_tvalid <= h2d_data.size() != 0;
    if (h2d_data.size() != 0) begin
      vif.h2d_tdata <= h2d_data[0];
      vif.h2d_tkeep <= h2d_keep[0];
      vif.h2d_tlast <= h2d_last[0];
      vif.h2d_tid <= h2d_tag[0];
      vif.h2d_tuser <= 1'b0;
    end
    vif.mbx_valid <= mbx_queue.size() != 0;
    if (mbx_queue.size() != 0) vif.mbx <= mbx_queue[0];
    vif.err_valid <= err_queue.size() != 0;
    if (err_queue.size() != 0) vif.err_record <= err_queue[0];
    vif.d2h_tready <= $urandom_range(0, 3) != 0;
    vif.cpl_req_ready <= 1'b1;
    vif.fwc_req_ready <= fwc_delay == 0 && !fwc_rsp_pending;
    vif.fwc_rsp_valid <= fwc_rsp_pending;
    vif.fwc_rsp <= '0;
  endfunction

  task run_cycles();
    forever begin
      @(posedge vif.clk);
      #(TB_DRIVE_PS);
      drive();
      #(TB_SAMPLE_PS - TB_DRIVE_PS);
      if (vif.rst_n === 1'b1) sample();
    end
  endtask
endclass

class mbo_env_selftest;
  static task wait_until_idle(mbo_env env, mbo_selftest_device device, int unsigned reads);
    int unsigned waited = 0;
    while ((device.r_done < reads || device.aw_queue.size() != 0 || device.w_queue.size() != 0) &&
           waited < 50000) begin
      @(posedge env.vif.clk);
      waited++;
    end
  endtask

  static task run(mbo_env env);
    mbo_selftest_device device = new(env);
    int unsigned writes = 200;
    int unsigned reads = 200;
    bit [31:0] value;
    bit [1:0] resp;
    int unsigned ids_used;

    fork
      device.run_cycles();
    join_none

    // Host memory with latency, backpressure, reordering and interleaving
    env.note("selftest: host memory writes");
    env.mem.latency = 40;
    env.mem.aw_bp_pct = 30;
    env.mem.w_bp_pct = 30;
    env.mem.ar_bp_pct = 30;
    env.mem.reorder = 1;
    env.mem.interleave = 1;
    for (int i = 0; i < int'(writes); i++) begin
      longint unsigned addr = 64'h8000_0000 + 64'($urandom_range(0, 15)) * 4096 +
          64'($urandom_range(0, 127));
      int unsigned room = (512 - int'({addr[8:5], 5'd0})) / 32;
      device.host_write(6'($urandom_range(0, 47)), addr, $urandom_range(1, room < 16 ? room : 16));
    end
    while ((device.b_seen < writes) && env.cycle < 200000) @(posedge env.vif.clk);
    if (device.b_seen != writes) env.fail($sformatf("selftest: %0d of %0d B responses",
                                                    device.b_seen, writes));

    env.note("selftest: host memory reads");
    for (int i = 0; i < int'(reads); i++) begin
      longint unsigned addr = 64'h8000_0000 + 64'($urandom_range(0, 16)) * 4096 +
          64'($urandom_range(0, 127)) * 32;
      int unsigned room = (512 - int'(addr[8:0])) / 32;
      device.host_read(6'($urandom_range(0, 63)), addr, $urandom_range(1, room < 16 ? room : 16));
    end
    wait_until_idle(env, device, reads);
    if (device.r_done != reads || device.r_mismatch != 0 || device.r_slverr != 0)
      env.fail($sformatf("selftest: %0d of %0d reads, %0d bytes differ, %0d error beats",
                         device.r_done, reads, device.r_mismatch, device.r_slverr));
    if (device.r_id_switches < reads)
      env.fail($sformatf("selftest: only %0d ID switches on R, interleaving not seen",
                         device.r_id_switches));
    env.note($sformatf("selftest: %0d reads checked, %0d ID switches on R", device.r_done,
                       device.r_id_switches));

    // Error injection answers exactly the requested count
    env.mem.add_error(64'h9000_0000, 64'h9000_1000, 0, 2);
    device.r_done = 0;
    for (int i = 0; i < 4; i++) device.host_read(6'(i), 64'h9000_0000, 2);
    wait_until_idle(env, device, 4);
    if (device.r_slverr != 4) env.fail($sformatf("selftest: %0d SLVERR beats, expected 4",
                                                 device.r_slverr));
    env.mem.clear_errors();

    // BAR driver against a plain register file
    env.note("selftest: BAR driver");
    env.bar.aw_w_skew_max = 3;
    for (int i = 0; i < 64; i++) env.bar.post_write32(0, 14'(4 * i), 32'h5A00_0000 + 32'(i));
    env.bar.wait_posted();
    for (int i = 0; i < 64; i++) begin
      env.bar.read32(0, 14'(4 * i), value, resp);
      if (value != 32'h5A00_0000 + 32'(i) || resp != RESP_OKAY)
        env.fail($sformatf("selftest: BAR dword %0d reads %h", i, value));
    end

    // Firmware tables through the control port
    env.note("selftest: firmware control port");
    env.fw.load_tables();
    if (device.fwc_requests != 12 + 2 * TB_FUNCS)
      env.fail($sformatf("selftest: %0d control requests", device.fwc_requests));

    // Back end serves reads and writes
    env.note("selftest: back end");
    env.be.max_packet_beats = 4;
    for (int tag = 0; tag < 8; tag++) begin
      mbo_cmd_t c = '0;
      c.tag = TAG_W'(tag);
      c.length = 4096;
      c.sqe[7:0] = tag % 2 == 0 ? 8'h02 : 8'h01;
      c.sqe[63:32] = 1;
      c.sqe[351:320] = 32'(tag);
      device.cmd_queue.push_back(c);
      if (tag % 2 == 1) begin
        for (int beat = 0; beat < 128; beat++) begin
          device.h2d_data.push_back({8{$urandom}});
          device.h2d_keep.push_back('1);
          device.h2d_last.push_back(beat == 127);
          device.h2d_tag.push_back(TAG_W'(tag));
        end
      end
    end

    // Error record and an identify command for the firmware
    begin
      mbo_err_rec_t record = '0;
      mbo_mbx_t entry = '0;
      record.code = ERR_CMD_OPCODE;
      record.tag = 11'd20;
      record.tag_valid = 1;
      device.err_queue.push_back(record);
      entry.tag = 11'(ADMIN_TAG_BASE);
      entry.sqe[7:0] = 8'h06;
      entry.length = 4096;
      device.mbx_queue.push_back(entry);
    end
    begin
      int unsigned waited = 0;
      while (device.completions.size() < 10 && waited < 50000) begin
        @(posedge env.vif.clk);
        waited++;
      end
    end
    env.wait_idle(50000);
    if (device.completions.size() != 10)
      env.fail($sformatf("selftest: %0d completions, expected 10", device.completions.size()));
    foreach (device.completions[i]) begin
      mbo_cpl_req_t c = device.completions[i];
      bit [14:0] want = c.tag == 20 ? NVME_SC_INVALID_OPCODE : 15'h0;
      if (c.status != want) env.fail($sformatf("selftest: tag %0d status %h", c.tag, c.status));
    end
    for (int tag = 0; tag < 8; tag += 2) begin
      if (!device.d2h_bytes.exists(tag) || device.d2h_bytes[tag] != 4096)
        env.fail($sformatf("selftest: D2H tag %0d incomplete", tag));
    end
    if (!device.d2h_bytes.exists(ADMIN_TAG_BASE) || device.d2h_bytes[ADMIN_TAG_BASE] != 4096)
      env.fail("selftest: identify data incomplete");
    if (device.d2h_mismatch != 0)
      env.fail($sformatf("selftest: %0d D2H bytes differ", device.d2h_mismatch));
    ids_used = device.d2h_bytes.size();
    env.note($sformatf("selftest: done, %0d D2H tags checked", ids_used));
  endtask
endclass

`else

class mbo_env_selftest;
  static task run(mbo_env env);
    env.fail("env_selftest runs only in the testbench build without the DUT (tb-selftest)");
  endtask
endclass

`endif

// Smoke test

class mbo_smoke_observer extends mbo_be_observer;
  mbo_cmd_t commands[$];
  mbo_cmd_t h2d_cmds[$];
  byte unsigned h2d_data[$][];
  bit h2d_errors[$];

  virtual function void command(mbo_cmd_t c);
    commands.push_back(c);
  endfunction

  virtual function void h2d_done(mbo_cmd_t c, byte unsigned data[], bit error_flag);
    h2d_cmds.push_back(c);
    h2d_data.push_back(data);
    h2d_errors.push_back(error_flag);
  endfunction
endclass

class mbo_smoke;
  // Host memory layout
  static longint unsigned ASQ_BASE = 64'h0000_0001_0000_0000;
  static longint unsigned ACQ_BASE = 64'h0000_0001_0001_0000;
  static longint unsigned IOSQ_BASE = 64'h0000_0001_0002_0000;
  static longint unsigned IOCQ_BASE = 64'h0000_0001_0003_0000;
  static longint unsigned READ_BUF = 64'h0000_0002_0000_0000;
  static longint unsigned WRITE_BUF = 64'h0000_0002_0001_0000;
  static longint unsigned MSIX_ADDR = 64'h0000_0000_FEE0_0040;
  static int unsigned QUEUE_ENTRIES = 32;
  static int unsigned POLL_LIMIT = 200000;

  static bit ok;

  static function void check(mbo_env env, bit condition, string what);
    if (!condition) begin
      env.fail($sformatf("smoke: %s", what));
      ok = 0;
    end
  endfunction

  static task write_reg(mbo_env env, bit [13:0] addr, bit [31:0] data);
    bit [1:0] resp;
    env.bar.write32(0, addr, data, resp);
    check(env, resp == RESP_OKAY, $sformatf("BAR write %h answered %0d", addr, resp));
  endtask

  static task read_reg(mbo_env env, bit [13:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    env.bar.read32(0, addr, data, resp);
    check(env, resp == RESP_OKAY, $sformatf("BAR read %h answered %0d", addr, resp));
  endtask

  // Build one SQE in host memory
  static function void put_sqe(mbo_env env, longint unsigned addr, bit [7:0] opcode,
                               bit [15:0] cid, bit [31:0] nsid, longint unsigned prp1,
                               bit [31:0] cdw10, bit [31:0] cdw11, bit [31:0] cdw12);
    byte unsigned zero[] = new[64];
    env.mem.write(addr, zero);
    env.mem.write32(addr, {cid, 8'h00, opcode});
    env.mem.write32(addr + 4, nsid);
    env.mem.write64(addr + 24, prp1);
    env.mem.write32(addr + 40, cdw10);
    env.mem.write32(addr + 44, cdw11);
    env.mem.write32(addr + 48, cdw12);
  endfunction

  static function bit [SQE_W-1:0] sqe_at(mbo_env env, longint unsigned addr);
    bit [SQE_W-1:0] sqe;
    for (int i = 0; i < 64; i++) sqe[8*i+:8] = env.mem.read_byte(addr + longint'(i));
    return sqe;
  endfunction

  // Wait for the CQE in a slot and check its fields
  static task expect_cqe(mbo_env env, string name, longint unsigned addr, bit [15:0] sq_id,
                         bit [15:0] sq_head, bit [15:0] cid, bit phase);
    int unsigned polls = 0;
    bit [31:0] dw2;
    bit [31:0] dw3;
    while (((env.mem.read32(addr + 12) >> 16) & 32'h1) != 32'(phase) && polls < POLL_LIMIT) begin
      @(posedge env.vif.clk);
      polls++;
    end
    if (polls >= POLL_LIMIT) begin
      check(env, 0, $sformatf("%s: no CQE at %h after %0d cycles", name, addr, POLL_LIMIT));
      return;
    end
    dw2 = env.mem.read32(addr + 8);
    dw3 = env.mem.read32(addr + 12);
    env.note($sformatf("smoke: %s CQE dw2 %h dw3 %h", name, dw2, dw3));
    check(env, dw2[31:16] == sq_id, $sformatf("%s: SQ ID %0d, expected %0d", name, dw2[31:16],
                                             sq_id));
    check(env, dw2[15:0] == sq_head, $sformatf("%s: SQ head %0d, expected %0d", name, dw2[15:0],
                                              sq_head));
    check(env, dw3[15:0] == cid, $sformatf("%s: CID %h, expected %h", name, dw3[15:0], cid));
    check(env, dw3[31:17] == 0, $sformatf("%s: status %h, expected 0", name, dw3[31:17]));
  endtask

  static task wait_msix(mbo_env env, string name, int unsigned count);
    int unsigned polls = 0;
    while (env.msix.msgs.size() < count && polls < POLL_LIMIT) begin
      @(posedge env.vif.clk);
      polls++;
    end
    check(env, env.msix.msgs.size() == count, $sformatf("%s: %0d MSI-X messages, expected %0d",
                                                       name, env.msix.msgs.size(), count));
    if (env.msix.msgs.size() == count) begin
      mbo_msix_msg msg = env.msix.msgs[count-1];
      check(env, msg.addr == MSIX_ADDR && msg.data == 32'h0000_0041,
            $sformatf("%s: MSI-X message %h to %h", name, msg.data, msg.addr));
    end
  endtask

  static task run(mbo_env env);
    mbo_smoke_observer observer = new;
    bit [31:0] value;
    int unsigned polls = 0;
    byte unsigned host[];
    byte unsigned zero[];
    int unsigned mismatches;

    ok = 1;
    env.be.add_observer(observer);
    env.note("smoke: start");

    // Clear the completion rings so a stale phase bit cannot match
    zero = new[16 * QUEUE_ENTRIES];
    env.mem.write(ACQ_BASE, zero);
    env.mem.write(IOCQ_BASE, zero);

    // Enable the controller
    write_reg(env, 14'h24, {4'd0, 12'(QUEUE_ENTRIES - 1), 4'd0, 12'(QUEUE_ENTRIES - 1)});
    write_reg(env, 14'h28, ASQ_BASE[31:0]);
    write_reg(env, 14'h2C, ASQ_BASE[63:32]);
    write_reg(env, 14'h30, ACQ_BASE[31:0]);
    write_reg(env, 14'h34, ACQ_BASE[63:32]);
    write_reg(env, 14'h14, 32'h0046_0001);
    do begin
      read_reg(env, 14'h1C, value);
      polls++;
    end while (!value[0] && !value[1] && polls < 1000);
    check(env, value[0] && !value[1], $sformatf("CSTS %h after enable", value));
    if (!ok) return;
    env.note("smoke: controller ready");

    env.fw.load_tables();
    env.note("smoke: tables loaded");

    // MSI-X vector 1 for the I/O CQ
    write_reg(env, 14'h2010, MSIX_ADDR[31:0]);
    write_reg(env, 14'h2014, MSIX_ADDR[63:32]);
    write_reg(env, 14'h2018, 32'h0000_0041);
    write_reg(env, 14'h201C, 32'h0000_0000);

    // Create I/O CQ 1 with vector 1, then I/O SQ 1 bound to it
    put_sqe(env, ASQ_BASE, 8'h05, 16'h0010, 0, IOCQ_BASE, {16'(QUEUE_ENTRIES - 1), 16'd1},
            {16'd1, 14'd0, 1'b1, 1'b1}, 0);
    write_reg(env, 14'h1000, 1);
    expect_cqe(env, "create CQ", ACQ_BASE, 0, 1, 16'h0010, 1);
    write_reg(env, 14'h1004, 1);
    put_sqe(env, ASQ_BASE + 64, 8'h01, 16'h0011, 0, IOSQ_BASE, {16'(QUEUE_ENTRIES - 1), 16'd1},
            {16'd1, 13'd0, 2'd0, 1'b1}, 0);
    write_reg(env, 14'h1000, 2);
    expect_cqe(env, "create SQ", ACQ_BASE + 16, 0, 2, 16'h0011, 1);
    write_reg(env, 14'h1004, 2);
    if (!ok) return;
    env.note("smoke: I/O queue pair 1 created");

    // Read 4 KiB from LBA 0x100 of namespace 1
    put_sqe(env, IOSQ_BASE, 8'h02, 16'h0020, 1, READ_BUF, 32'h100, 0, 32'd7);
    write_reg(env, 14'h1008, 1);
    expect_cqe(env, "read", IOCQ_BASE, 1, 1, 16'h0020, 1);
    write_reg(env, 14'h100C, 1);
    env.mem.read(READ_BUF, 4096, host);
    mismatches = 0;
    foreach (host[i]) if (host[i] != mbo_d2h_byte(1, 64'h100, i)) mismatches++;
    check(env, mismatches == 0, $sformatf("read: %0d of 4096 host bytes differ", mismatches));
    check(env, observer.commands.size() == 1, $sformatf("read: back end saw %0d commands",
                                                       observer.commands.size()));
    if (observer.commands.size() >= 1) begin
      mbo_cmd_t c = observer.commands[0];
      check(env, c.sqe == sqe_at(env, IOSQ_BASE) && c.qid == 1 && c.fn == 0 && c.length == 4096,
            $sformatf("read: command qid %0d fn %0d length %0d", c.qid, c.fn, c.length));
    end
    wait_msix(env, "read", 1);
    env.note("smoke: read checked");

    // Write 4 KiB of random data to LBA 0x200
    host = new[4096];
    foreach (host[i]) host[i] = 8'($urandom);
    env.mem.write(WRITE_BUF, host);
    put_sqe(env, IOSQ_BASE + 64, 8'h01, 16'h0021, 1, WRITE_BUF, 32'h200, 0, 32'd7);
    write_reg(env, 14'h1008, 2);
    expect_cqe(env, "write", IOCQ_BASE + 16, 1, 2, 16'h0021, 1);
    write_reg(env, 14'h100C, 2);
    check(env, observer.h2d_cmds.size() == 1, $sformatf("write: back end took %0d H2D commands",
                                                       observer.h2d_cmds.size()));
    if (observer.h2d_cmds.size() >= 1) begin
      mismatches = 0;
      foreach (host[i])
        if (i >= observer.h2d_data[0].size() || observer.h2d_data[0][i] != host[i]) mismatches++;
      check(env, mismatches == 0 && observer.h2d_data[0].size() == 4096 && !observer.h2d_errors[0],
            $sformatf("write: %0d of 4096 back end bytes differ, %0d received, error flag %0d",
                      mismatches, observer.h2d_data[0].size(), observer.h2d_errors[0]));
      check(env, observer.h2d_cmds[0].sqe == sqe_at(env, IOSQ_BASE + 64),
            "write: command SQE differs from the host entry");
    end
    wait_msix(env, "write", 2);
    env.note("smoke: write checked");

    // Only the enable event is expected on the error stream
    env.wait_idle();
    foreach (env.fw.err_log[i])
      check(env, env.fw.err_log[i].code == EVT_ENABLED,
            $sformatf("error record code %h reported", env.fw.err_log[i].code));
    env.note("smoke: done");
  endtask
endclass

// Fetch reads outstanding under an I/O load

// Fetch reads at the host port, from the AR to the last R beat, apart by class
class mbo_fetch_reads extends mbo_mem_observer;
  mbo_ref_model model;
  int unsigned io_now;
  int unsigned admin_now;
  int unsigned io_peak;
  int unsigned io_reads;
  int unsigned io_entries;
  int unsigned admin_reads;
  int unsigned io_at_admin;

  function new(mbo_ref_model model);
    this.model = model;
  endfunction

  function bit is_fetch(mbo_mem_access a);
    return !a.is_write && int'(a.id) >= ID_FETCH_BASE && int'(a.id) < ID_FETCH_BASE + ID_FETCH_NUM;
  endfunction

  function bit is_admin(mbo_mem_access a);
    mbo_ref_sq sq = model.sq_at(a.addr);
    return sq != null && sq.qid == 0;
  endfunction

  virtual function void access(mbo_mem_access a);
    if (!is_fetch(a)) return;
    if (is_admin(a)) begin
      if (admin_reads == 0) io_at_admin = io_now;
      admin_now++;
      admin_reads++;
      return;
    end
    io_now++;
    io_reads++;
    io_entries += a.len / 64;
    if (io_now > io_peak) io_peak = io_now;
  endfunction

  virtual function void read_done(mbo_mem_access a);
    if (!is_fetch(a)) return;
    if (is_admin(a)) admin_now--;
    else io_now--;
  endfunction

  // Start a new window from the reads now outstanding
  function void restart();
    io_peak = io_now;
    io_reads = 0;
    io_entries = 0;
    admin_reads = 0;
  endfunction
endclass

class mbo_tests_fetch32 extends mbo_tests_fetch_held;
  // Submission fetcher, 32 fetches outstanding
  localparam int unsigned IO_FETCHES_REQUIRED = 32;
  // Reads take 800 ns at 575 MHz, writes 40 cycles
  localparam int unsigned SLOW_READ_CYCLES = 460;
  localparam int unsigned WRITE_CYCLES = 40;
  localparam int unsigned IO_QUEUES = 8;
  localparam int unsigned IO_READS_PER_QUEUE = 40;
  localparam int unsigned IO_WAIT = 3000;
  localparam int unsigned ADMIN_COMMANDS = 4;
  localparam int unsigned ADMIN_WAIT = 3000;

  // I/O SQs rung deep with slow host reads, then admin commands while the I/O reads are out
  static task fetch_io_outstanding();
    int fns[$] = '{0};
    mbo_fetch_reads reads;
    mbo_ref_sq sqs[$];
    mbo_ref_cmd io[$];
    mbo_ref_cmd admin[$];
    bit [63:0] rung;
    int unsigned waited = 0;
    int unsigned handed;
    int unsigned io_at_ring;
    start(fns, 0, IO_QUEUES * IO_READS_PER_QUEUE + 64, 33, 64);
    host.create_cq(1, 1024);
    for (int q = 1; q <= IO_QUEUES; q++) begin
      mbo_ref_sq sq;
      host.create_sq(q, 128, 1, 0, sq);
      sqs.push_back(sq);
    end
    reads = new(model);
    env.mem.add_observer(reads);
    env.mem.latency = WRITE_CYCLES;
    env.mem.add_delay(0, 64'hFFFF_FFFF_FFFF_FFFF, SLOW_READ_CYCLES - WRITE_CYCLES);
    host.db_pct = 0;
    env.note($sformatf("tests: %0d I/O SQs of 128 entries, host reads answered after %0d cycles and writes after %0d",
                       IO_QUEUES, SLOW_READ_CYCLES, WRITE_CYCLES));

    // Ring the I/O SQs alone and wait for the I/O fetch reads to reach the required count
    repeat (2) @(posedge env.vif.clk);
    reads.restart();
    for (int n = 0; n < IO_READS_PER_QUEUE; n++) begin
      foreach (sqs[i]) begin
        mbo_ref_cmd c;
        host.rw(sqs[i], 0, 512, 0, c);
        io.push_back(c);
      end
    end
    foreach (sqs[i]) host.ring(sqs[i]);
    rung = env.cycle;
    while (reads.io_now < IO_FETCHES_REQUIRED && waited < IO_WAIT) begin
      @(posedge env.vif.clk);
      waited++;
    end
    env.note($sformatf("tests: %0d reads of 512 bytes rung at cycle %0d, %0d I/O fetch reads of %0d entries and %0d admin fetch reads in %0d cycles, at most %0d I/O reads outstanding",
                       io.size(), rung, reads.io_reads, reads.io_entries, reads.admin_reads,
                       waited, reads.io_peak));
    expect_true(reads.admin_reads == 0,
                $sformatf("fetch_io_outstanding: %0d admin fetch reads while only I/O SQs were rung",
                          reads.admin_reads));
    expect_true(reads.io_peak >= IO_FETCHES_REQUIRED,
                $sformatf("fetch_io_outstanding: at most %0d I/O fetch reads outstanding at the host port within %0d cycles, %0d required",
                          reads.io_peak, IO_WAIT, IO_FETCHES_REQUIRED));

    // Ring Get Features while the I/O reads are still out
    io_at_ring = reads.io_now;
    for (int n = 0; n < ADMIN_COMMANDS; n++) begin
      mbo_ref_cmd c;
      mbo_tests_repair_b::admin_get_queues(c);
      admin.push_back(c);
    end
    rung = env.cycle;
    wait_dispatched(admin, ADMIN_WAIT, waited);
    handed = mbo_tests_repair_b::count_dispatched(admin);
    env.note($sformatf("tests: %0d of %0d Get Features rung at cycle %0d with %0d I/O fetch reads outstanding, handed to the mailbox in %0d cycles, first admin fetch read with %0d I/O fetch reads outstanding",
                       handed, admin.size(), rung, io_at_ring, waited, reads.io_at_admin));
    expect_true(io_at_ring >= IO_FETCHES_REQUIRED,
                $sformatf("fetch_io_outstanding: %0d I/O fetch reads outstanding when the Get Features were rung, %0d expected",
                          io_at_ring, IO_FETCHES_REQUIRED));
    expect_true(handed == admin.size(),
                $sformatf("fetch_io_outstanding: %0d of %0d Get Features reached the mailbox within %0d cycles under the I/O load",
                          handed, admin.size(), ADMIN_WAIT));

    // Drain every command
    final_all();
  endtask

  static task run(string name, mbo_env e);
    env = e;
    case (name)
      "fetch_io_outstanding": fetch_io_outstanding();
      default: env.fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass

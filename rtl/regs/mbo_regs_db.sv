// Pending-tail table

module mbo_regs_db
  import mbo_pkg::*;
#(
    parameter  int NUM_QUEUES = 129,
    localparam int ENTRIES    = 2 * NUM_QUEUES,
    localparam int ENTRY_W    = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Lookup from the BAR write pipeline
    input  logic               lookup_valid_s2,
    input  logic [ENTRY_W-1:0] lookup_entry_s2,
    output logic               lookup_exists_s3,
    output logic [ QPTR_W-1:0] lookup_size_m1_s3,

    // Accepted doorbell
    input logic               update_valid_s4,
    input logic [ENTRY_W-1:0] update_entry_s4,
    input logic [ QPTR_W-1:0] update_value_s4,

    // Queue existence and size
    input logic       qinfo_valid,
    input mbo_qinfo_t qinfo,

    // Commit to the queue context store
    output logic           commit_valid,
    input  logic           commit_ready,
    output mbo_db_commit_t commit
);

  localparam int GROUP_SIZE = 32;
  localparam int GROUP_INDEX_W = $clog2(GROUP_SIZE);
  localparam int GROUPS = (ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int PADDED_ENTRIES = GROUPS * GROUP_SIZE;
  localparam int COMMIT_DEPTH = 4;
  localparam int COMMIT_COUNT_W = $clog2(COMMIT_DEPTH + 1);

  // Lowest set bit of a group request
  function automatic logic [GROUP_SIZE-1:0] lowest_set(input logic [GROUP_SIZE-1:0] bits);
    logic [GROUP_SIZE-1:0] lowest;
    logic                  seen;
    lowest = '0;
    seen   = 1'b0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      lowest[i] = bits[i] && !seen;
      seen      = seen || bits[i];
    end
    return lowest;
  endfunction

  // Index of a one-hot group vector
  function automatic logic [GROUP_INDEX_W-1:0] encode(input logic [GROUP_SIZE-1:0] onehot);
    logic [GROUP_INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      if (onehot[i]) begin
        index = index | GROUP_INDEX_W'(i);
      end
    end
    return index;
  endfunction

  // Entries strictly above a one-hot position
  function automatic logic [GROUP_SIZE-1:0] above(input logic [GROUP_SIZE-1:0] onehot);
    logic [GROUP_SIZE-1:0] mask;
    logic                  seen;
    mask = '0;
    seen = 1'b0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      mask[i] = seen;
      seen    = seen || onehot[i];
    end
    return mask;
  endfunction

  logic           [       ENTRIES-1:0] pending;
  logic           [       ENTRIES-1:0] pending_next;
  logic           [       ENTRIES-1:0] pending_set;
  logic           [       ENTRIES-1:0] pending_drain;
  logic           [       ENTRIES-1:0] pending_wipe;
  logic           [PADDED_ENTRIES-1:0] pending_padded;
  logic           [       ENTRIES-1:0] exists;
  logic           [       ENTRY_W-1:0] qinfo_entry;

  logic                                lookup_valid_s3;
  logic           [       ENTRY_W-1:0] lookup_entry_s3;
  logic                                exists_read_s3;
  logic                                bypass_hit_s3;
  logic                                bypass_exists_s3;
  logic           [        QPTR_W-1:0] bypass_size_m1_s3;
  logic           [        QPTR_W-1:0] size_rdata_s3;
  logic                                update_kill_s4;
  logic                                update_fire_s4;

  logic           [        GROUPS-1:0] cand_valid_s1;
  logic           [        GROUPS-1:0] cand_live_s1;
  logic           [ GROUP_INDEX_W-1:0] cand_index_s1     [GROUPS];
  logic           [    GROUP_SIZE-1:0] cand_onehot_s1    [GROUPS];
  logic           [        GROUPS-1:0] group_grant;
  logic           [       GROUP_W-1:0] group_grant_index;
  logic                                group_grant_valid;
  logic           [        GROUPS-1:0] group_consume;
  logic                                drain_credit;
  logic                                drain_fire;
  logic           [ GROUP_INDEX_W-1:0] drain_pick_index;
  logic           [    GROUP_SIZE-1:0] drain_pick_onehot;

  logic                                drain_valid_s2;
  logic           [       GROUP_W-1:0] drain_group_s2;
  logic           [ GROUP_INDEX_W-1:0] drain_index_s2;
  logic           [        GROUPS-1:0] drain_here_s2;
  logic           [    GROUP_SIZE-1:0] drain_onehot_s2;
  logic           [       ENTRY_W-1:0] drain_entry_s2;
  logic                                drain_valid_s3;
  logic           [       ENTRY_W-1:0] drain_entry_s3;
  logic                                drain_kill_s3;
  logic           [        QPTR_W-1:0] value_rdata_s3;
  logic                                commit_push_s3;
  mbo_db_commit_t                      commit_data_s3;
  logic           [COMMIT_COUNT_W-1:0] commit_count;
  // verilator lint_off UNUSEDSIGNAL
  // Room is reserved before each drain, so push readiness is read only by the bound checker.
  logic                                commit_fifo_ready;
  // verilator lint_on UNUSEDSIGNAL

  assign qinfo_entry = ENTRY_W'({qinfo.gq, qinfo.is_cq});

  // Keep sizes and doorbell values in RAM
  // The SR-IOV table has 576 entries of two 16-bit fields, so both fields sit in 1R1W RAMs with
  // one writer each (qinfo for sizes, the BAR pipeline for values) while exists and pending stay
  // in flops, because reset must clear them and the drain scans every pending bit each cycle.
  mbo_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(QPTR_W)
  ) u_size_ram (
      .clk  (clk),
      .re   (lookup_valid_s2),
      .raddr(lookup_entry_s2),
      .rdata(size_rdata_s3),
      .we   (qinfo_valid),
      .waddr(qinfo_entry),
      .wdata(qinfo.size_m1)
  );

  mbo_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(QPTR_W)
  ) u_value_ram (
      .clk  (clk),
      .re   (drain_valid_s2),
      .raddr(drain_entry_s2),
      .rdata(value_rdata_s3),
      .we   (update_valid_s4),
      .waddr(update_entry_s4),
      .wdata(update_value_s4)
  );

  // Track queue existence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exists <= '0;
    end else if (qinfo_valid) begin
      exists[qinfo_entry] <= qinfo.exists;
    end
  end

  // Register the lookup with a bypass of this cycle's qinfo
  // The RAM returns old data when qinfo writes the entry being read, so the write is captured
  // beside the read and preferred at s3.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s3 <= 1'b0;
    end else begin
      lookup_valid_s3 <= lookup_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s2) begin
      lookup_entry_s3   <= lookup_entry_s2;
      exists_read_s3    <= exists[lookup_entry_s2];
      bypass_hit_s3     <= qinfo_valid && (qinfo_entry == lookup_entry_s2);
      bypass_exists_s3  <= qinfo.exists;
      bypass_size_m1_s3 <= qinfo.size_m1;
    end
  end

  assign lookup_exists_s3  = bypass_hit_s3 ? bypass_exists_s3 : exists_read_s3;
  assign lookup_size_m1_s3 = bypass_hit_s3 ? bypass_size_m1_s3 : size_rdata_s3;

  // Drop an accepted doorbell whose queue changed after the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_kill_s4 <= 1'b0;
    end else begin
      update_kill_s4 <= lookup_valid_s3 && qinfo_valid && (qinfo_entry == lookup_entry_s3);
    end
  end

  assign update_fire_s4 = update_valid_s4 && !update_kill_s4;

  // Update pending bits
  // A doorbell landing in its entry's drain cycle wins over the clear, so the entry stays
  // pending with the new value while the drain sends the value read from RAM.
  assign pending_set = update_fire_s4 ? (ENTRIES'(1) << update_entry_s4) : '0;
  assign pending_drain = drain_valid_s2 ? (ENTRIES'(1) << drain_entry_s2) : '0;
  assign pending_wipe = qinfo_valid ? (ENTRIES'(1) << qinfo_entry) : '0;
  assign pending_next = ((pending & ~pending_drain) | pending_set) & ~pending_wipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (update_fire_s4 || drain_valid_s2 || qinfo_valid) begin
      pending <= pending_next;
    end
  end

  assign pending_padded = PADDED_ENTRIES'(pending);

  // Pick one candidate per group
  // A group holds its candidate until the second level takes it. The next pick always skips the
  // held candidate and the entry being drained, whose pending bits clear only at the end of the
  // cycle, so a taken candidate is replaced without a bubble.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP_SIZE-1:0] group_pending;
    logic [GROUP_SIZE-1:0] cand_above_s1;
    logic [GROUP_SIZE-1:0] drain_onehot;
    logic [GROUP_SIZE-1:0] exclude;
    logic [GROUP_SIZE-1:0] request;
    logic [GROUP_SIZE-1:0] request_above;
    logic [GROUP_SIZE-1:0] next_onehot;
    logic                  next_valid;
    logic                  load;

    assign group_pending = pending_padded[g*GROUP_SIZE+:GROUP_SIZE];
    assign drain_onehot = drain_here_s2[g] ? drain_onehot_s2 : '0;
    assign exclude = (cand_valid_s1[g] ? cand_onehot_s1[g] : '0) | drain_onehot;
    assign request = group_pending & ~exclude;
    assign request_above = request & cand_above_s1;
    assign next_onehot = lowest_set((|request_above) ? request_above : request);
    assign next_valid = |request;

    assign cand_live_s1[g] = cand_valid_s1[g] && |(group_pending & cand_onehot_s1[g]);
    assign load = group_consume[g] || !cand_live_s1[g];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cand_valid_s1[g] <= 1'b0;
        cand_index_s1[g] <= '0;
        cand_onehot_s1[g] <= '0;
        cand_above_s1    <= '1;
      end else if (load) begin
        cand_valid_s1[g] <= next_valid;
        if (next_valid) begin
          cand_index_s1[g] <= encode(next_onehot);
          cand_onehot_s1[g] <= next_onehot;
          cand_above_s1    <= above(next_onehot);
        end
      end
    end
  end

  // Pick one group round robin
  mbo_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cand_live_s1),
      .advance    (drain_fire),
      .grant      (group_grant),
      .grant_index(group_grant_index),
      .grant_valid(group_grant_valid)
  );

  // Drain only with room reserved in the commit FIFO
  assign drain_credit = (COMMIT_COUNT_W + 1)'(commit_count) + (COMMIT_COUNT_W + 1)'(drain_valid_s2)
      + (COMMIT_COUNT_W + 1)'(drain_valid_s3) < (COMMIT_COUNT_W + 1)'(COMMIT_DEPTH);
  assign drain_fire = group_grant_valid && drain_credit;
  assign group_consume = drain_fire ? group_grant : '0;

  always_comb begin
    drain_pick_index  = '0;
    drain_pick_onehot = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_grant[g]) begin
        drain_pick_index  = drain_pick_index | cand_index_s1[g];
        drain_pick_onehot = drain_pick_onehot | cand_onehot_s1[g];
      end
    end
  end

  // Read the value and clear pending
  // The drained position is also kept one-hot with a bit per group, so the next pick masks it
  // without decoding the drained index.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_s2  <= 1'b0;
      drain_group_s2  <= '0;
      drain_index_s2  <= '0;
      drain_here_s2   <= '0;
      drain_onehot_s2 <= '0;
    end else begin
      drain_valid_s2 <= drain_fire;
      drain_here_s2  <= group_consume;
      if (drain_fire) begin
        drain_group_s2  <= group_grant_index;
        drain_index_s2  <= drain_pick_index;
        drain_onehot_s2 <= drain_pick_onehot;
      end
    end
  end

  assign drain_entry_s2 = ENTRY_W'({drain_group_s2, drain_index_s2});

  // Send the commit unless the queue was deleted meanwhile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_s3 <= 1'b0;
      drain_entry_s3 <= '0;
      drain_kill_s3  <= 1'b0;
    end else begin
      drain_valid_s3 <= drain_valid_s2;
      if (drain_valid_s2) begin
        drain_entry_s3 <= drain_entry_s2;
        drain_kill_s3  <= qinfo_valid && (qinfo_entry == drain_entry_s2);
      end
    end
  end

  assign commit_push_s3 = drain_valid_s3 && !drain_kill_s3
      && !(qinfo_valid && (qinfo_entry == drain_entry_s3));

  assign commit_data_s3.is_cq = drain_entry_s3[0];
  assign commit_data_s3.gq = GQ_W'(drain_entry_s3 >> 1);
  assign commit_data_s3.value = value_rdata_s3;

  mbo_fifo #(
      .WIDTH($bits(mbo_db_commit_t)),
      .DEPTH(COMMIT_DEPTH)
  ) u_commit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_push_s3),
      .in_ready (commit_fifo_ready),
      .in_data  (commit_data_s3),
      .out_valid(commit_valid),
      .out_ready(commit_ready),
      .out_data (commit),
      .count    (commit_count)
  );

endmodule

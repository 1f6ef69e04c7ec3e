// Tag pools and command table

module mbo_cmd_parse_tags
  import mbo_pkg::*;
  import mbo_cmd_parse_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IO_TAG_COUNT = IO_TAGS
) (
    input logic clk,
    input logic rst_n,

    // Function state
    input logic [NUM_FUNCS-1:0] fn_disabling,
    input logic [NUM_FUNCS-1:0] pipe_idle,

    // Allocation stage and the stage before it
    input  logic                         alloc_valid_s4,
    input  logic                         alloc_admin_s4,
    // The PF build ignores the function number.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [     FN_W-1:0] alloc_fn_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         alloc_valid_s5,
    input  logic                         alloc_take_s5,
    input  logic                         alloc_admin_s5,
    input  logic         [     FN_W-1:0] alloc_fn_s5,
    input  logic         [NUM_FUNCS-1:0] alloc_fn_hit_s5,
    input  mbo_cmd_ent_t                 alloc_entry_s5,
    output logic         [    TAG_W-1:0] alloc_tag_s5,

    // Hand-over to the back end or firmware
    input logic [BACK_SOURCES-1:0]            back_valid,
    input logic [BACK_SOURCES-1:0][TAG_W-1:0] back_tag,
    input logic [BACK_SOURCES-1:0][ FN_W-1:0] back_fn,

    // Tags closed by the front end
    input logic          front_free_valid,
    input mbo_tag_free_t front_free,

    // Completion engine
    input  logic                           claim_valid,
    input  logic               [TAG_W-1:0] claim_tag,
    output logic                           claim_rsp_valid,
    output mbo_cpl_claim_rsp_t             claim_rsp,
    input  logic                           free_valid,
    input  logic               [TAG_W-1:0] free_tag,
    output logic                           free_stale_s2,

    // Pool state
    output logic                                 entry_done_valid,
    output mbo_entry_done_t                      entry_done,
    output logic            [    TAG_W-1:0]      io_free,
    output logic            [MAX_FUNCS-1:0][6:0] admin_free,
    output logic            [MAX_FUNCS-1:0]      fn_idle
);

  localparam int ADMIN_TAGS = admin_tags_of(NUM_FUNCS);
  localparam int TAGS = IO_TAG_COUNT + ADMIN_TAGS;
  localparam int ADMIN_PER_FUNC = ADMIN_TAGS / NUM_FUNCS;
  localparam int IO_TAG_W = $clog2(IO_TAG_COUNT);
  localparam int ADMIN_TAG_W = $clog2(ADMIN_TAGS);
  localparam int INDEX_W = $clog2(TAGS);
  localparam int ADMIN_LOCAL_W = (ADMIN_PER_FUNC > 1) ? $clog2(ADMIN_PER_FUNC) : 1;
  localparam int ADMIN_FREE_W = 7;
  localparam int POOL_SEL_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int CMD_ENT_W = $bits(mbo_cmd_ent_t);
  localparam int MEMBER_W = 5;
  localparam int GROUP_SIZE = 1 << MEMBER_W;
  localparam int GROUPS = TAGS / GROUP_SIZE;
  localparam int GROUP_W = INDEX_W - MEMBER_W;

  // Tag decoded into a group and a member within it
  typedef struct packed {
    logic [GROUPS-1:0]     group;
    logic [GROUP_SIZE-1:0] member;
  } tag_select_t;

  logic                                                         alloc_io_s5;
  logic                                                         alloc_adm_s5;
  logic         [            POOL_SEL_W-1:0]                    alloc_pool_s5;
  logic         [            POOL_SEL_W-1:0]                    alloc_pool_s4;
  logic                                                         alloc_reload_s4;
  logic         [             NUM_FUNCS-1:0]                    alloc_pool_take_s5;
  logic         [              IO_TAG_W-1:0]                    io_tag;
  logic         [             NUM_FUNCS-1:0][ADMIN_LOCAL_W-1:0] admin_local;
  logic         [             NUM_FUNCS-1:0][ADMIN_LOCAL_W-1:0] admin_fill_local;
  logic         [         ADMIN_LOCAL_W-1:0]                    alloc_admin_local_s5;

  // Frees from the completion engine and the front end share one port
  logic                                                         return_valid;
  logic         [                 TAG_W-1:0]                    return_tag;
  logic                                                         return_io;
  logic                                                         return_admin;
  logic         [            POOL_SEL_W-1:0]                    return_pool;
  logic                                                         return_io_s1;
  logic         [              IO_TAG_W-1:0]                    return_io_tag_s1;
  logic         [             NUM_FUNCS-1:0]                    return_admin_s1;
  logic         [             NUM_FUNCS-1:0][ADMIN_LOCAL_W-1:0] return_local_s1;

  // Pool levels seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                         io_ready;
  logic         [             NUM_FUNCS-1:0]                    admin_ready;
  logic         [$clog2(IO_TAG_COUNT+1)-1:0]                    io_fresh_count;
  logic         [$clog2(IO_TAG_COUNT+1)-1:0]                    io_fifo_count;
  logic                                                         io_free_ready;
  logic         [             NUM_FUNCS-1:0]                    admin_free_ready;
  logic                                                         alloc_ready_s5;
  logic                                                         alloc_pick_match_s5;
  logic         [             NUM_FUNCS-1:0]                    admin_fill_valid;
  logic                                                         io_fill_valid;
  logic         [              IO_TAG_W-1:0]                    io_fill_value;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tag ownership and stale marks
  logic         [                GROUPS-1:0][   GROUP_SIZE-1:0] tag_open;
  logic         [                GROUPS-1:0][   GROUP_SIZE-1:0] tag_out;
  logic         [                GROUPS-1:0][   GROUP_SIZE-1:0] tag_stale;
  logic                                                         alloc_valid_s6;
  logic         [                 TAG_W-1:0]                    alloc_tag_s6;
  tag_select_t                                                  alloc_select_s7;
  tag_select_t  [          BACK_SOURCES-1:0]                    back_select_s1;
  tag_select_t                                                  free_select_s1;
  tag_select_t                                                  front_select_s1;
  tag_select_t                                                  claim_select_s3;
  tag_select_t                                                  sweep_select_c;

  // Claim pipeline
  logic                                                         claim_valid_s1;
  logic         [                 TAG_W-1:0]                    claim_tag_s1;
  logic         [            GROUP_SIZE-1:0]                    claim_member_s1;
  logic                                                         claim_valid_s2;
  logic         [                 TAG_W-1:0]                    claim_tag_s2;
  logic         [                GROUPS-1:0]                    claim_group_s2;
  logic         [                GROUPS-1:0]                    claim_held_s2;
  logic         [                GROUPS-1:0]                    claim_stale_s2;
  logic         [                GROUPS-1:0]                    free_group_stale_s2;
  logic                                                         claim_hit_s2;
  logic                                                         claim_owned_s2;
  mbo_cmd_ent_t                                                 table_rdata_s2;
  logic                                                         claim_owned_s3;
  logic         [                 TAG_W-1:0]                    claim_tag_s3;
  logic                                                         claim_owned_s4;
  logic         [                 TAG_W-1:0]                    claim_tag_s4;

  // Disable sweep
  logic                                                         sweep_hit_b;
  logic         [                 TAG_W-1:0]                    sweep_tag_b;

  // Place the admin tags right after the I/O tags in the state and table
  // At the package I/O tag count the index is the tag itself.
  function automatic logic [INDEX_W-1:0] tag_index(input logic [TAG_W-1:0] tag);
    return tag[TAG_W-1] ? INDEX_W'(IO_TAG_COUNT) + INDEX_W'(tag[ADMIN_TAG_W-1:0])
        : INDEX_W'(tag[IO_TAG_W-1:0]);
  endfunction

  // Refuse a tag past either pool, so that it never selects a state bit
  function automatic logic tag_in_range(input logic [TAG_W-1:0] tag);
    return tag[TAG_W-1] ? ((tag - TAG_W'(ADMIN_TAG_BASE)) < TAG_W'(ADMIN_TAGS))
        : (tag < TAG_W'(IO_TAG_COUNT));
  endfunction

  function automatic tag_select_t tag_select(input logic valid, input logic [TAG_W-1:0] tag);
    tag_select_t               select;
    logic        [INDEX_W-1:0] index;
    index = tag_index(tag);
    for (int g = 0; g < GROUPS; g++) begin
      select.group[g] = valid && tag_in_range(tag) && (index[INDEX_W-1:MEMBER_W] == GROUP_W'(g));
    end
    for (int m = 0; m < GROUP_SIZE; m++) begin
      select.member[m] = index[MEMBER_W-1:0] == MEMBER_W'(m);
    end
    return select;
  endfunction

  // Pool of the allocation
  assign alloc_io_s5  = alloc_valid_s5 && alloc_take_s5 && !alloc_admin_s5;
  assign alloc_adm_s5 = alloc_valid_s5 && alloc_take_s5 && alloc_admin_s5;

  // Merge the two free sources
  // The front end holds the completion engine off for the cycle it frees a tag itself.
  assign return_valid = free_valid || front_free_valid;
  assign return_tag   = front_free_valid ? front_free.tag : free_tag;
  assign return_io    = return_valid && !return_tag[TAG_W-1];
  assign return_admin = return_valid && return_tag[TAG_W-1];

  // Register the merged free for every pool
  // The local tag number is registered per pool, because it would otherwise fan out to every
  // FIFO entry of all 32 admin pools. The pools and free counts see a free a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_io_s1    <= 1'b0;
      return_admin_s1 <= '0;
    end else begin
      return_io_s1 <= return_io;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        return_admin_s1[f] <= return_admin && (return_pool == POOL_SEL_W'(f));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (return_io) begin
      return_io_tag_s1 <= return_tag[IO_TAG_W-1:0];
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (return_admin && (return_pool == POOL_SEL_W'(f))) begin
        return_local_s1[f] <= return_tag[ADMIN_LOCAL_W-1:0];
      end
    end
  end

  if (NUM_FUNCS > 1) begin : g_pool_multi
    assign alloc_pool_s4 = POOL_SEL_W'(alloc_fn_s4);
    assign alloc_pool_s5 = POOL_SEL_W'(alloc_fn_s5);
    assign return_pool   = POOL_SEL_W'(return_tag[TAG_W-2:0] >> ADMIN_LOCAL_W);
  end else begin : g_pool_single
    assign alloc_pool_s4 = '0;
    assign alloc_pool_s5 = '0;
    assign return_pool   = '0;
  end

  assign alloc_pool_take_s5 = alloc_fn_hit_s5 & {NUM_FUNCS{alloc_adm_s5}};

  // I/O pool
  mbo_cmd_parse_free_list #(
      .DEPTH(IO_TAG_COUNT)
  ) u_io_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc_io_s5),
      .alloc_ready(io_ready),
      .alloc_value(io_tag),
      .fill_valid (io_fill_valid),
      .fill_value (io_fill_value),
      .free_valid (return_io_s1),
      .free_value (return_io_tag_s1),
      .free_ready (io_free_ready),
      .fresh_count(io_fresh_count),
      .fifo_count (io_fifo_count)
  );

  // Admin pools, one per function
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_pool
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(ADMIN_PER_FUNC+1)-1:0] fresh_count;
    logic [$clog2(ADMIN_PER_FUNC+1)-1:0] fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */

    mbo_cmd_parse_free_list #(
        .DEPTH(ADMIN_PER_FUNC)
    ) u_admin_pool (
        .clk        (clk),
        .rst_n      (rst_n),
        .alloc      (alloc_pool_take_s5[f]),
        .alloc_ready(admin_ready[f]),
        .alloc_value(admin_local[f]),
        .fill_valid (admin_fill_valid[f]),
        .fill_value (admin_fill_local[f]),
        .free_valid (return_admin_s1[f]),
        .free_value (return_local_s1[f]),
        .free_ready (admin_free_ready[f]),
        .fresh_count(fresh_count),
        .fifo_count (fifo_count)
    );
  end

  assign alloc_ready_s5 = alloc_admin_s5 ? admin_ready[alloc_pool_s5] : io_ready;

  // Pick the admin tag in S4
  // The head of the S4 function is registered for S5, so allocation needs no mux over the pools.
  // A pool that allocates in S5 or has an empty head reloads in this cycle, so its fill value is
  // the head that S5 will see.
  assign alloc_reload_s4 = !admin_ready[alloc_pool_s4]
      || (alloc_adm_s5 && (alloc_pool_s5 == alloc_pool_s4));

  always_ff @(posedge clk) begin
    if (alloc_valid_s4 && alloc_admin_s4) begin
      alloc_admin_local_s5 <= alloc_reload_s4
          ? admin_fill_local[alloc_pool_s4] : admin_local[alloc_pool_s4];
    end
  end

  assign alloc_pick_match_s5 = !alloc_admin_s5 || !admin_ready[alloc_pool_s5]
      || (admin_local[alloc_pool_s5] == alloc_admin_local_s5);

  // Tag of the allocation
  assign alloc_tag_s5 = alloc_admin_s5
      ? TAG_W'(ADMIN_TAG_BASE) + TAG_W'({alloc_pool_s5, alloc_admin_local_s5})
      : TAG_W'(io_tag);

  // Decode every write port into a register
  // Each port writes the ownership bits one cycle after its request, from decoded selects so
  // that no tag compare fans out into the state array. The allocation registers its tag first
  // and writes two cycles after S5, which is still ahead of any release of the tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_s6  <= 1'b0;
      alloc_select_s7 <= '0;
      back_select_s1  <= '0;
      free_select_s1  <= '0;
      front_select_s1 <= '0;
      claim_select_s3 <= '0;
    end else begin
      alloc_valid_s6  <= alloc_valid_s5 && alloc_take_s5;
      alloc_select_s7 <= tag_select(alloc_valid_s6, alloc_tag_s6);
      for (int s = 0; s < BACK_SOURCES; s++) begin
        back_select_s1[s] <= tag_select(back_valid[s], back_tag[s]);
      end
      free_select_s1  <= tag_select(free_valid && !front_free_valid, free_tag);
      front_select_s1 <= tag_select(front_free_valid, front_free.tag);
      claim_select_s3 <= tag_select(claim_owned_s2, claim_tag_s2);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid_s5 && alloc_take_s5) begin
      alloc_tag_s6 <= alloc_tag_s5;
    end
  end

  // Ownership bits
  // An open tag is allocated and not yet claimed, an out tag is released and not yet freed.
  // FRONT is open only, BACK is both and CPL is out only. The front end frees a FRONT tag by
  // clearing its open bit.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar m = 0; m < GROUP_SIZE; m++) begin : g_member
      logic open_set;
      logic open_clear;
      logic out_set;
      logic out_clear;
      logic stale_set;

      assign open_set = alloc_select_s7.group[g] && alloc_select_s7.member[m];
      assign open_clear = (claim_select_s3.group[g] && claim_select_s3.member[m])
          || (front_select_s1.group[g] && front_select_s1.member[m]);
      assign out_clear = free_select_s1.group[g] && free_select_s1.member[m];
      assign stale_set = sweep_select_c.group[g] && sweep_select_c.member[m] && tag_out[g][m];

      always_comb begin
        out_set = 1'b0;
        for (int s = 0; s < BACK_SOURCES; s++) begin
          out_set = out_set || (back_select_s1[s].group[g] && back_select_s1[s].member[m]);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_open[g][m]  <= 1'b0;
          tag_out[g][m]   <= 1'b0;
          tag_stale[g][m] <= 1'b0;
        end else begin
          if (open_set || open_clear) begin
            tag_open[g][m] <= !open_clear;
          end
          if (out_set || out_clear) begin
            tag_out[g][m] <= !out_clear;
          end
          // Clear the mark at the free and again at the next allocation
          if (stale_set || out_clear || open_set) begin
            tag_stale[g][m] <= !(out_clear || open_set);
          end
        end
      end
    end
  end

  // Claim S1 read one member of every group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_s1 <= 1'b0;
      claim_valid_s2 <= 1'b0;
      claim_owned_s3 <= 1'b0;
      claim_owned_s4 <= 1'b0;
    end else begin
      claim_valid_s1 <= claim_valid;
      claim_valid_s2 <= claim_valid_s1;
      claim_owned_s3 <= claim_owned_s2;
      claim_owned_s4 <= claim_owned_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (claim_valid) begin
      claim_tag_s1    <= claim_tag;
      claim_member_s1 <= tag_select(1'b1, claim_tag).member;
    end
    if (claim_valid_s1) begin
      claim_tag_s2   <= claim_tag_s1;
      claim_group_s2 <= tag_select(1'b1, claim_tag_s1).group;
      for (int g = 0; g < GROUPS; g++) begin
        claim_held_s2[g]  <= |(tag_open[g] & tag_out[g] & claim_member_s1);
        claim_stale_s2[g] <= |(tag_stale[g] & claim_member_s1);
      end
    end
    if (claim_valid_s2) begin
      claim_tag_s3 <= claim_tag_s2;
    end
    if (claim_owned_s3) begin
      claim_tag_s4 <= claim_tag_s3;
    end
  end

  // Read the stale mark of a completion free
  // The mark is read in the cycle its free clears it, so the answer comes two cycles after the
  // free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_group_stale_s2 <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        free_group_stale_s2[g] <= free_select_s1.group[g]
            && |(tag_stale[g] & free_select_s1.member);
      end
    end
  end

  assign free_stale_s2 = |free_group_stale_s2;

  // Claim S2 pick the group and own the tag
  // The S1 read misses the two claims ahead, whose clears are still in flight, so an owned
  // claim of the same tag among them refuses this one. Ports other than the claim write one
  // cycle after their request, so the S1 read sees exactly the requests before the claim.
  assign claim_hit_s2 = (claim_owned_s3 && (claim_tag_s3 == claim_tag_s2))
      || (claim_owned_s4 && (claim_tag_s4 == claim_tag_s2));
  assign claim_owned_s2 = claim_valid_s2 && |(claim_held_s2 & claim_group_s2) && !claim_hit_s2;

  // Command table
  // Register the write next to each group of banks, because the tag and entry of S5 would
  // otherwise drive every bank of the table.
  mbo_ram_1r1w #(
      .DEPTH      (TAGS),
      .WIDTH      (CMD_ENT_W),
      .WRITE_STAGE(1'b1)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (claim_valid_s1),
      .raddr(tag_index(claim_tag_s1)),
      .rdata(table_rdata_s2),
      .we   (alloc_valid_s5 && alloc_take_s5),
      .waddr(tag_index(alloc_tag_s5)),
      .wdata(alloc_entry_s5)
  );

  // Answer claims three cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_rsp_valid <= 1'b0;
    end else begin
      claim_rsp_valid <= claim_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (claim_valid_s2) begin
      claim_rsp.owned <= claim_owned_s2;
      claim_rsp.stale <= claim_owned_s2 && |(claim_stale_s2 & claim_group_s2);
      claim_rsp.entry <= claim_owned_s2 ? table_rdata_s2 : '0;
    end
  end

  // Disable sweep and front-end counts
  mbo_cmd_parse_sweep #(
      .NUM_FUNCS   (NUM_FUNCS),
      .IO_TAG_COUNT(IO_TAG_COUNT)
  ) u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .fn_disabling    (fn_disabling),
      .pipe_idle       (pipe_idle),
      .alloc_valid_s5  (alloc_valid_s5),
      .alloc_take_s5   (alloc_take_s5),
      .alloc_io_s5     (alloc_io_s5),
      .alloc_io_tag_s5 (io_tag),
      .alloc_fn_s5     (alloc_fn_s5),
      .alloc_fn_hit_s5 (alloc_fn_hit_s5),
      .back_valid      (back_valid),
      .back_fn         (back_fn),
      .front_free_valid(front_free_valid),
      .front_free_fn   (front_free.fn),
      .sweep_hit_b     (sweep_hit_b),
      .sweep_tag_b     (sweep_tag_b),
      .fn_idle         (fn_idle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_select_c <= '0;
    end else begin
      sweep_select_c <= tag_select(sweep_hit_b, sweep_tag_b);
    end
  end

  // Free counts move with the entry-done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_done_valid <= 1'b0;
      entry_done       <= '0;
      io_free          <= TAG_W'(IO_TAG_COUNT);
      admin_free       <= '0;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        admin_free[f] <= ADMIN_FREE_W'(ADMIN_PER_FUNC);
      end
    end else begin
      entry_done_valid <= alloc_valid_s5;
      if (alloc_valid_s5) begin
        entry_done.admin    <= alloc_admin_s5;
        entry_done.took_tag <= alloc_take_s5;
        entry_done.fn       <= alloc_fn_s5;
      end
      if (alloc_io_s5 != return_io_s1) begin
        io_free <= return_io_s1 ? io_free + 1'b1 : io_free - 1'b1;
      end
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (alloc_pool_take_s5[f] != return_admin_s1[f]) begin
          admin_free[f] <= return_admin_s1[f] ? admin_free[f] + 1'b1 : admin_free[f] - 1'b1;
        end
      end
    end
  end

endmodule

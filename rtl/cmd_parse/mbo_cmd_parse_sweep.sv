// Disable sweep and front-end tag counts

module mbo_cmd_parse_sweep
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

    // Allocation
    input logic                            alloc_valid_s5,
    input logic                            alloc_take_s5,
    // The PF build has no function table.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            alloc_io_s5,
    input logic [$clog2(IO_TAG_COUNT)-1:0] alloc_io_tag_s5,
    input logic [                FN_W-1:0] alloc_fn_s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [           NUM_FUNCS-1:0] alloc_fn_hit_s5,

    // Tags leaving the front end
    input logic [BACK_SOURCES-1:0]           back_valid,
    input logic [BACK_SOURCES-1:0][FN_W-1:0] back_fn,
    input logic                              front_free_valid,
    input logic [        FN_W-1:0]           front_free_fn,

    // Tag to mark stale
    output logic                 sweep_hit_b,
    output logic [    TAG_W-1:0] sweep_tag_b,
    output logic [MAX_FUNCS-1:0] fn_idle
);

  localparam int TAGS = IO_TAG_COUNT + admin_tags_of(NUM_FUNCS);
  localparam int LAST_TAG = ADMIN_TAG_BASE + admin_tags_of(NUM_FUNCS) - 1;
  localparam int ADMIN_PER_FUNC = admin_tags_of(NUM_FUNCS) / NUM_FUNCS;
  localparam int IO_TAG_W = $clog2(IO_TAG_COUNT);
  localparam int ADMIN_STEP = ADMIN_TAG_BASE - IO_TAG_COUNT + 1;
  localparam int ADMIN_LOCAL_W = (ADMIN_PER_FUNC > 1) ? $clog2(ADMIN_PER_FUNC) : 1;
  localparam int FN_COUNT_W = $clog2(TAGS + 1);
  localparam int FN_SEL_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int DROP_SOURCES = BACK_SOURCES + 1;

  // Front-end owned tags per function
  logic [   NUM_FUNCS-1:0][FN_COUNT_W-1:0] front_count;
  logic [   NUM_FUNCS-1:0]                 front_zero;
  logic [DROP_SOURCES-1:0]                 drop_valid_s1;
  logic [DROP_SOURCES-1:0][      FN_W-1:0] drop_fn_s1;

  // Sweep state
  logic [   NUM_FUNCS-1:0]                 disabling_prev;
  logic [   NUM_FUNCS-1:0]                 disable_start;
  logic [   NUM_FUNCS-1:0]                 sweep_wanted;
  logic [   NUM_FUNCS-1:0]                 sweep_ready;
  logic                                    sweep_start;
  logic [    FN_SEL_W-1:0]                 sweep_start_fn;
  logic                                    sweep_active;
  logic [    FN_SEL_W-1:0]                 sweep_fn;
  logic [       TAG_W-1:0]                 sweep_tag;
  logic [       TAG_W-1:0]                 sweep_step;
  logic                                    sweep_valid_b;
  logic [        FN_W-1:0]                 sweep_io_fn_b;
  logic [        FN_W-1:0]                 sweep_tag_fn_b;
  logic                                    sweep_valid_c;

  /* verilator lint_off UNUSEDSIGNAL */
  // The PF build ignores the function number.
  function automatic logic [FN_SEL_W-1:0] fn_select(input logic [FN_W-1:0] fn);
    return (NUM_FUNCS > 1) ? FN_SEL_W'(fn) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find disable starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabling_prev <= '0;
    end else begin
      disabling_prev <= fn_disabling;
    end
  end

  assign disable_start = fn_disabling & ~disabling_prev;

  // Pick a function to sweep
  // A sweep starts once the function has no front-end tag left, so no tag of it can be
  // released behind the sweep.
  assign sweep_ready   = sweep_wanted & front_zero;
  assign sweep_start   = !sweep_active && !sweep_valid_b && !sweep_valid_c && |sweep_ready;

  always_comb begin
    sweep_start_fn = '0;
    for (int f = NUM_FUNCS - 1; f >= 0; f--) begin
      if (sweep_ready[f]) begin
        sweep_start_fn = FN_SEL_W'(f);
      end
    end
  end

  // Step from the last I/O tag to the first admin tag
  // The step is 1 at the package I/O tag count.
  assign sweep_step = (sweep_tag == TAG_W'(IO_TAG_COUNT - 1)) ? TAG_W'(ADMIN_STEP) : TAG_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_wanted <= '0;
      sweep_active <= 1'b0;
      sweep_fn     <= '0;
      sweep_tag    <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (disable_start[f]) begin
          sweep_wanted[f] <= 1'b1;
        end else if (sweep_start && (sweep_start_fn == FN_SEL_W'(f))) begin
          sweep_wanted[f] <= 1'b0;
        end
      end
      if (sweep_start) begin
        sweep_active <= 1'b1;
        sweep_fn     <= sweep_start_fn;
        sweep_tag    <= '0;
      end else if (sweep_active) begin
        sweep_active <= sweep_tag != TAG_W'(LAST_TAG);
        sweep_tag    <= sweep_tag + sweep_step;
      end
    end
  end

  // Sweep A read the function of the tag
  if (NUM_FUNCS > 1) begin : g_fn_table
    mbo_ram_1r1w #(
        .DEPTH(IO_TAG_COUNT),
        .WIDTH(FN_W)
    ) u_fn_table (
        .clk  (clk),
        .re   (sweep_active && !sweep_tag[TAG_W-1]),
        .raddr(sweep_tag[IO_TAG_W-1:0]),
        .rdata(sweep_io_fn_b),
        .we   (alloc_io_s5),
        .waddr(alloc_io_tag_s5),
        .wdata(alloc_fn_s5)
    );
  end else begin : g_fn_single
    assign sweep_io_fn_b = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_b <= 1'b0;
      sweep_valid_c <= 1'b0;
    end else begin
      sweep_valid_b <= sweep_active;
      sweep_valid_c <= sweep_valid_b;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_active) begin
      sweep_tag_b <= sweep_tag;
    end
  end

  // Sweep B match the function
  // Admin tags name their function by number. The mark is set a cycle later and only on a tag
  // that is still out, so a tag freed during the sweep is never marked.
  always_comb begin
    sweep_tag_fn_b = sweep_io_fn_b;
    if (sweep_tag_b[TAG_W-1]) begin
      sweep_tag_fn_b = (NUM_FUNCS > 1) ? FN_W'(sweep_tag_b[TAG_W-2:0] >> ADMIN_LOCAL_W) : '0;
    end
  end

  assign sweep_hit_b = sweep_valid_b && (fn_select(sweep_tag_fn_b) == sweep_fn);

  // Count front-end tags per function
  // The count rises with the allocation and falls a cycle after a tag leaves, which can only
  // delay an idle indication or a sweep.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_s1 <= '0;
      drop_fn_s1    <= '0;
    end else begin
      for (int s = 0; s < BACK_SOURCES; s++) begin
        drop_valid_s1[s] <= back_valid[s];
        drop_fn_s1[s]    <= back_fn[s];
      end
      drop_valid_s1[BACK_SOURCES] <= front_free_valid;
      drop_fn_s1[BACK_SOURCES]    <= front_free_fn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_count <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        logic [FN_COUNT_W-1:0] leaving;
        leaving = '0;
        for (int s = 0; s < DROP_SOURCES; s++) begin
          leaving = leaving +
              FN_COUNT_W'(drop_valid_s1[s] && (fn_select(drop_fn_s1[s]) == FN_SEL_W'(f)));
        end
        front_count[f] <= front_count[f] - leaving
            + FN_COUNT_W'(alloc_valid_s5 && alloc_take_s5 && alloc_fn_hit_s5[f]);
      end
    end
  end

  // Report idle functions
  always_comb begin
    fn_idle = '1;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      front_zero[f] = front_count[f] == '0;
      fn_idle[f] = front_zero[f] && pipe_idle[f] && !sweep_wanted[f] && !disable_start[f]
          && !((sweep_active || sweep_valid_b || sweep_valid_c) && (sweep_fn == FN_SEL_W'(f)));
    end
  end


endmodule

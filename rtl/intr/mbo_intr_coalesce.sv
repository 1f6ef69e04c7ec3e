// Interrupt coalescing

module mbo_intr_coalesce
  import mbo_pkg::*;
  import mbo_intr_pkg::*;
#(
    parameter  int NUM_FUNCS       = PF_FUNCS,
    parameter  int QUEUES_PER_FUNC = PF_IOQ_PER_FUNC + 1,
    localparam int NUM_VECTORS     = NUM_FUNCS * QUEUES_PER_FUNC,
    localparam int VECTOR_INDEX_W  = $clog2(NUM_VECTORS)
) (
    input logic clk,
    input logic rst_n,

    // Counted CQE events
    // verilator lint_off UNUSEDSIGNAL
    // The enable bit of an event is checked before it arrives, and entries past NUM_FUNCS
    // are unused.
    input  logic            event_valid,
    output logic            event_ready,
    input  mbo_intr_event_t event_in,

    // Controller
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    input logic                          ctrl_all_cfg_wr_valid,
    input mbo_cfg_wr_t                   ctrl_all_cfg_wr,
    // verilator lint_on UNUSEDSIGNAL

    // Due vectors
    output logic                      due_valid,
    output logic [VECTOR_INDEX_W-1:0] due_vector
);

  localparam int LOCAL_W = $clog2(QUEUES_PER_FUNC);
  localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int COUNT_W = 8;
  localparam int TICK_W = 24;
  localparam logic [TICK_W-1:0] TICK_RESET = TICK_W'(57_500);
  localparam logic [TICK_W-1:0] TICK_MIN = TICK_W'(2 * NUM_VECTORS);

  // Aggregation state of a vector
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] ticks;
  } aggregate_t;

  // Coalescing settings of a function
  typedef struct packed {
    logic [COUNT_W-1:0] time_limit;
    logic [COUNT_W-1:0] threshold;
  } fn_setting_t;

  typedef enum logic {
    OP_EVENT,
    OP_TICK
  } op_kind_e;

  // One read-modify-write of a vector
  typedef struct packed {
    op_kind_e                  kind;
    logic [FN_INDEX_W-1:0]     fn;
    logic [VECTOR_INDEX_W-1:0] vector;
    logic                      immediate;
  } op_t;

  // Settings
  fn_setting_t [NUM_FUNCS-1:0] fn_setting;
  logic [NUM_VECTORS-1:0] vector_cd;
  logic [TICK_W-1:0] tick_cycles;
  logic [TICK_W-1:0] tick_count;
  logic tick;
  logic [NUM_FUNCS-1:0] fn_resetting;
  logic [NUM_FUNCS-1:0] fn_stopped;

  // Timer sweep
  logic sweep_active;
  logic sweep_again;
  logic [FN_INDEX_W-1:0] sweep_fn;
  logic [LOCAL_W-1:0] sweep_local;
  logic [VECTOR_INDEX_W-1:0] sweep_vector;
  logic sweep_last;

  // Vectors whose RAM word is valid
  logic [NUM_VECTORS-1:0] vector_live;

  // Pipeline
  op_t event_op;
  op_t sweep_op;
  logic event_hazard;
  logic sweep_hazard;
  logic take_event;
  logic take_sweep;
  logic prefer_sweep;
  logic valid_s0;
  op_t op_s0;
  logic valid_s1;
  op_t op_s1;
  logic valid_s2;
  op_t op_s2;
  aggregate_t state_s1;
  logic live_s1;
  aggregate_t state_s2;
  fn_setting_t setting_s2;
  logic due_s2;
  logic write_s2;
  aggregate_t next_s2;

  // Load the settings
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    assign fn_resetting[f] = ctrl_all_fn_state[f].resetting;
    assign fn_stopped[f]   = ctrl_all_fn_state[f].disabling || ctrl_all_fn_state[f].resetting;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_setting[f] <= '0;
      end else if (fn_resetting[f]) begin
        fn_setting[f] <= '0;
      end else if (ctrl_all_cfg_wr_valid && ctrl_all_cfg_wr.target == CFG_COALESCE_FN
                   && ctrl_all_cfg_wr.fn == FN_W'(f)) begin
        fn_setting[f] <= '{
            time_limit: ctrl_all_cfg_wr.data[15:8],
            threshold: ctrl_all_cfg_wr.data[7:0]
        };
      end
    end

    for (genvar l = 0; l < QUEUES_PER_FUNC; l++) begin : g_vector
      localparam int V = f * QUEUES_PER_FUNC + l;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vector_cd[V] <= 1'b0;
        end else if (fn_resetting[f]) begin
          vector_cd[V] <= 1'b0;
        end else if (ctrl_all_cfg_wr_valid && ctrl_all_cfg_wr.target == CFG_COALESCE
                     && ctrl_all_cfg_wr.fn == FN_W'(f) && ctrl_all_cfg_wr.index == 9'(l)) begin
          vector_cd[V] <= ctrl_all_cfg_wr.data[16];
        end
      end
    end
  end

  // Divide the clock into ticks
  // A tick below twice the vector count is raised to that count. Events take turns with the
  // sweep, so a sweep can need that many cycles, and a shorter tick would make timers late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_cycles <= TICK_RESET;
      tick_count  <= TICK_RESET - 1'b1;
    end else if (ctrl_all_cfg_wr_valid && ctrl_all_cfg_wr.target == CFG_TICK) begin
      tick_cycles <= (ctrl_all_cfg_wr.data[TICK_W-1:0] < TICK_MIN) ? TICK_MIN
          : ctrl_all_cfg_wr.data[TICK_W-1:0];
      tick_count <= '0;
    end else if (tick) begin
      tick_count <= tick_cycles - 1'b1;
    end else begin
      tick_count <= tick_count - 1'b1;
    end
  end

  assign tick = tick_count == '0;

  // Visit every vector once per tick
  // A sweep takes NUM_VECTORS cycles, and up to twice that while events take turns with it. A
  // tick that comes while one runs starts the next sweep at its end.
  assign sweep_last = sweep_vector == VECTOR_INDEX_W'(NUM_VECTORS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      sweep_again  <= 1'b0;
      sweep_fn     <= '0;
      sweep_local  <= '0;
      sweep_vector <= '0;
    end else begin
      if (tick && sweep_active && !(take_sweep && sweep_last)) begin
        sweep_again <= 1'b1;
      end else if (take_sweep && sweep_last) begin
        sweep_again <= 1'b0;
      end
      if (take_sweep) begin
        sweep_active <= !sweep_last || sweep_again || tick;
        sweep_vector <= sweep_last ? '0 : sweep_vector + 1'b1;
        if (sweep_local == LOCAL_W'(QUEUES_PER_FUNC - 1)) begin
          sweep_local <= '0;
          sweep_fn    <= sweep_last ? '0 : sweep_fn + 1'b1;
        end else begin
          sweep_local <= sweep_local + 1'b1;
        end
      end else if (tick) begin
        sweep_active <= 1'b1;
      end
    end
  end

  // Offer the two kinds of operation
  always_comb begin
    fn_setting_t setting;
    setting = fn_setting[FN_INDEX_W'(event_in.fn)];
    event_op = '{
        kind: OP_EVENT,
        fn: FN_INDEX_W'(event_in.fn),
        vector: VECTOR_INDEX_W'(event_in.vector),
        immediate:
        (
        setting.threshold == '0 && setting.time_limit == '0
        ) ||
        vector_cd[VECTOR_INDEX_W'(event_in.vector)]
        ||
        event_in.local_vector
        == '0
    };
    sweep_op = '{kind: OP_TICK, fn: sweep_fn, vector: sweep_vector, immediate: 1'b0};
  end

  // Hold back an operation on a vector still in the pipeline
  // The RAM returns old data for a vector written in the same cycle, so a vector in any later
  // stage waits instead of being bypassed.
  assign event_hazard = (valid_s1 && op_s1.vector == event_op.vector)
      || (valid_s2 && op_s2.vector == event_op.vector);
  assign sweep_hazard = (valid_s1 && op_s1.vector == sweep_op.vector)
      || (valid_s2 && op_s2.vector == sweep_op.vector);

  // Choose one operation a cycle
  // Events and the sweep take turns when both wait.
  always_comb begin
    logic event_go;
    logic sweep_go;
    event_go   = event_valid && !event_hazard;
    sweep_go   = sweep_active && !sweep_hazard;
    take_event = event_go && !(sweep_go && prefer_sweep);
    take_sweep = sweep_go && !take_event;
  end

  assign event_ready = take_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_sweep <= 1'b0;
    end else if (take_event || take_sweep) begin
      prefer_sweep <= take_event;
    end
  end

  // Read the vector state
  always_comb begin
    valid_s0 = take_event || take_sweep;
    op_s0    = take_event ? event_op : sweep_op;
  end

  mbo_ram_1r1w #(
      .DEPTH(NUM_VECTORS),
      .WIDTH($bits(aggregate_t))
  ) u_state (
      .clk  (clk),
      .re   (valid_s0),
      .raddr(op_s0.vector),
      .rdata(state_s1),
      .we   (write_s2),
      .waddr(op_s2.vector),
      .wdata(next_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      op_s1   <= op_s0;
      live_s1 <= vector_live[op_s0.vector];
    end
    if (valid_s1) begin
      op_s2      <= op_s1;
      state_s2   <= live_s1 ? state_s1 : '0;
      setting_s2 <= fn_setting[op_s1.fn];
    end
  end

  // Count, age or clear the vector
  // A timer is aged only while the vector holds uncounted CQEs. It fires on the visit after
  // TIME visits, which lands between TIME and TIME + 1 ticks after the first CQE.
  always_comb begin
    due_s2   = 1'b0;
    write_s2 = valid_s2 && !fn_stopped[op_s2.fn];
    next_s2  = '0;
    unique case (op_s2.kind)
      OP_EVENT: begin
        if (op_s2.immediate || state_s2.count == setting_s2.threshold) begin
          due_s2 = 1'b1;
        end else begin
          next_s2.count = state_s2.count + 1'b1;
          next_s2.ticks = (state_s2.count == '0) ? '0 : state_s2.ticks;
        end
      end
      OP_TICK: begin
        write_s2 = valid_s2 && !fn_stopped[op_s2.fn] && state_s2.count != '0;
        if (state_s2.ticks == setting_s2.time_limit) begin
          due_s2 = state_s2.count != '0;
        end else begin
          next_s2.count = state_s2.count;
          next_s2.ticks = state_s2.ticks + 1'b1;
        end
      end
    endcase
  end

  // Mark the vectors that hold a count
  // A stopped function drops its counts and timers at once by clearing these bits, and its
  // operations still in the pipeline write nothing.
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_live
    for (genvar l = 0; l < QUEUES_PER_FUNC; l++) begin : g_vector
      localparam int V = f * QUEUES_PER_FUNC + l;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vector_live[V] <= 1'b0;
        end else if (fn_stopped[f]) begin
          vector_live[V] <= 1'b0;
        end else if (write_s2 && op_s2.vector == VECTOR_INDEX_W'(V)) begin
          vector_live[V] <= next_s2.count != '0;
        end
      end
    end
  end

  // Report a due vector unless its function is stopping
  assign due_valid  = write_s2 && due_s2;
  assign due_vector = op_s2.vector;

endmodule

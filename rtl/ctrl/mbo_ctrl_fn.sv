// Controller function state table

module mbo_ctrl_fn
  import mbo_pkg::*;
  import mbo_ctrl_pkg::*;
#(
    parameter  int NUM_FUNCS  = PF_FUNCS,
    localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Event engine
    input mbo_ctrl_engine_e                  engine_state,
    input logic             [FN_INDEX_W-1:0] engine_fn_index,
    input logic                              engine_cc_en,
    input logic             [           1:0] engine_cc_shn,
    input logic                              engine_checks_ok,

    // Queue op result
    input mbo_ctrl_port_e       port_owner,
    input logic                 op_done,
    input logic           [3:0] qctx_ctrl_op_status,

    // Shutdown acknowledge
    input logic                  fwc_fn_ack,
    input logic [FN_INDEX_W-1:0] fwc_fn_index,

    // Function scan and reset requests
    input logic                  engine_scan_take,
    input logic [FN_INDEX_W-1:0] engine_scan_index,
    input logic                  engine_scan_shutdown_done,
    input logic [ NUM_FUNCS-1:0] engine_flr_req,

    // Function state
    output mbo_ctrl_fn_t  [NUM_FUNCS-1:0] fn_all_state,
    output mbo_csts_t     [MAX_FUNCS-1:0] ctrl_regs_csts,
    output mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state
);

  mbo_ctrl_fn_t fn_q[NUM_FUNCS];

  // Update the per-function state
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_function
    logic engine_here;
    logic engine_owns;
    logic decide_here;
    logic scan_here;
    logic flr_apply;

    assign engine_here = engine_fn_index == FN_INDEX_W'(f);
    assign engine_owns = engine_here && (engine_state != ENG_IDLE);
    assign decide_here = engine_here && (engine_state == ENG_DECIDE) && !fn_q[f].resetting;
    assign scan_here   = engine_scan_take && (engine_scan_index == FN_INDEX_W'(f));

    // Start a pending reset only while the engine is not working on the function
    assign flr_apply   = fn_q[f].flr_pending && !engine_owns && !scan_here;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_q[f] <= '0;
      end else begin
        // Count settling cycles of a wait
        if ((fn_q[f].disabling || (fn_q[f].shutdown == SD_WAIT_IDLE)) && (fn_q[f].settle != '1))
        begin
          fn_q[f].settle <= fn_q[f].settle + 1'b1;
        end

        // Enable, disable or shutdown request
        if (decide_here) begin
          if (!fn_q[f].en && engine_cc_en) begin
            fn_q[f].en <= 1'b1;
            if (!engine_checks_ok) begin
              fn_q[f].cfs <= 1'b1;
            end
          end else if (fn_q[f].en && !engine_cc_en) begin
            fn_q[f].en        <= 1'b0;
            fn_q[f].ready     <= 1'b0;
            fn_q[f].disabling <= 1'b1;
            fn_q[f].epoch     <= fn_q[f].epoch + 1'b1;
            fn_q[f].shutdown  <= SD_NONE;
            fn_q[f].settle    <= '0;
          end else if (fn_q[f].en && (engine_cc_shn != 2'd0) && fn_q[f].ready
              && !fn_q[f].quiesce) begin
            fn_q[f].quiesce  <= 1'b1;
            fn_q[f].shst     <= SHST_BUSY;
            fn_q[f].shutdown <= SD_WAIT_ACK;
          end
        end

        // Admin queue creation result
        if (engine_here && op_done && (port_owner == PORT_ENGINE)) begin
          if ((engine_state == ENG_CREATE_CQ) && (qctx_ctrl_op_status != FWS_OK)) begin
            fn_q[f].cfs <= 1'b1;
          end else if (engine_state == ENG_CREATE_SQ) begin
            if (qctx_ctrl_op_status == FWS_OK) begin
              fn_q[f].rdy   <= 1'b1;
              fn_q[f].ready <= 1'b1;
            end else begin
              fn_q[f].cfs <= 1'b1;
            end
          end
        end

        // Disable complete
        if (engine_here && (engine_state == ENG_FINISH)) begin
          fn_q[f].rdy       <= 1'b0;
          fn_q[f].cfs       <= 1'b0;
          fn_q[f].shst      <= SHST_NORMAL;
          fn_q[f].disabling <= 1'b0;
          fn_q[f].quiesce   <= 1'b0;
          fn_q[f].resetting <= 1'b0;
        end

        // Shutdown acknowledged by firmware
        if (fwc_fn_ack && (fwc_fn_index == FN_INDEX_W'(f)) && (fn_q[f].shutdown == SD_WAIT_ACK))
        begin
          fn_q[f].shutdown <= SD_WAIT_IDLE;
          fn_q[f].settle   <= '0;
        end

        // Shutdown complete
        if (scan_here && engine_scan_shutdown_done) begin
          fn_q[f].shst     <= SHST_DONE;
          fn_q[f].shutdown <= SD_NONE;
        end

        // Function-level reset
        if (engine_flr_req[f] && !fn_q[f].resetting && !fn_q[f].flr_pending) begin
          fn_q[f].flr_pending <= 1'b1;
        end
        if (flr_apply) begin
          fn_q[f].flr_pending <= 1'b0;
          fn_q[f].resetting   <= 1'b1;
          fn_q[f].en          <= 1'b0;
          fn_q[f].ready       <= 1'b0;
          fn_q[f].disabling   <= 1'b1;
          fn_q[f].shutdown    <= SD_NONE;
          fn_q[f].settle      <= '0;
          if (!fn_q[f].disabling) begin
            fn_q[f].epoch <= fn_q[f].epoch + 1'b1;
          end
        end
      end
    end
  end

  // Publish CSTS and the function state
  always_comb begin
    ctrl_regs_csts    = '0;
    ctrl_all_fn_state = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      fn_all_state[f]                = fn_q[f];
      ctrl_regs_csts[f].rdy          = fn_q[f].rdy;
      ctrl_regs_csts[f].cfs          = fn_q[f].cfs;
      ctrl_regs_csts[f].shst         = fn_q[f].shst;
      ctrl_all_fn_state[f].ready     = fn_q[f].ready;
      ctrl_all_fn_state[f].disabling = fn_q[f].disabling;
      ctrl_all_fn_state[f].quiesce   = fn_q[f].quiesce;
      ctrl_all_fn_state[f].resetting = fn_q[f].resetting;
      ctrl_all_fn_state[f].epoch     = fn_q[f].epoch;
    end
  end

endmodule

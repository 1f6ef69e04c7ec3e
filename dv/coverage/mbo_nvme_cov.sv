// Top-level cover points

module mbo_nvme_cov
  import mbo_pkg::*;
#(
    parameter int NUM_FUNCS       = PF_FUNCS,
    parameter int QUEUES_PER_FUNC = PF_IOQ_PER_FUNC + 1
) (
    input logic clk,
    input logic rst_n,

    // Host port
    input logic             m_axi_rvalid,
    input logic             m_axi_rready,
    input logic [HID_W-1:0] m_axi_rid,
    input logic [      1:0] m_axi_rresp,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready,
    input logic [HID_W-1:0] m_axi_bid,
    input logic [      1:0] m_axi_bresp,

    // Error stream
    input logic         err_valid,
    input logic         err_ready,
    input mbo_err_rec_t err_record,

    // Queue operations and claims
    input logic       ctrl_qctx_op_valid,
    input logic       qctx_ctrl_op_ready,
    input mbo_qop_t   ctrl_qctx_op,
    input logic       qctx_fetch_claim_valid,
    input mbo_claim_t qctx_fetch_claim,
    input logic       arb_qctx_claim_valid,
    input logic       qctx_arb_claim_ready,
    input logic [GQ_W-1:0] arb_qctx_claim_gq,

    // PRP registration
    input logic         parse_walk_reg_valid,
    input logic         walk_parse_reg_ready,
    input mbo_prp_reg_t parse_walk_reg,

    // Completion posting
    input logic          qctx_cpl_post_rsp_valid,
    input mbo_post_rsp_t qctx_cpl_post_rsp,

    // Controller state
    input mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    input mbo_csts_t     [MAX_FUNCS-1:0] ctrl_regs_csts,
    input logic          [    TAG_W-1:0] parse_all_io_free
);

  // Access kinds of the host port, by ID range
  typedef enum logic [2:0] {
    ACCESS_DATA_READ,
    ACCESS_FETCH,
    ACCESS_LIST,
    ACCESS_DATA_WRITE,
    ACCESS_CQE,
    ACCESS_MSIX
  } access_e;

  // Controller states of a function as the host sees them
  typedef enum logic [2:0] {
    STATE_OFF,
    STATE_READY,
    STATE_FAILED,
    STATE_SHUTTING,
    STATE_SHUT,
    STATE_DISABLING,
    STATE_RESETTING
  } fn_state_e;

  function automatic access_e read_kind(input logic [HID_W-1:0] id);
    if (id >= HID_W'(ID_WALK_BASE)) return ACCESS_LIST;
    if (id >= HID_W'(ID_FETCH_BASE)) return ACCESS_FETCH;
    return ACCESS_DATA_READ;
  endfunction

  function automatic access_e write_kind(input logic [HID_W-1:0] id);
    if (id >= HID_W'(ID_INTR_BASE)) return ACCESS_MSIX;
    if (id >= HID_W'(ID_CPL_BASE)) return ACCESS_CQE;
    return ACCESS_DATA_WRITE;
  endfunction

  function automatic fn_state_e state_of(input mbo_fn_state_t state, input mbo_csts_t csts);
    if (state.resetting) return STATE_RESETTING;
    if (state.disabling) return STATE_DISABLING;
    if (csts.shst == 2'd1) return STATE_SHUTTING;
    if (csts.shst == 2'd2) return STATE_SHUT;
    if (csts.rdy) return STATE_READY;
    if (csts.cfs) return STATE_FAILED;
    return STATE_OFF;
  endfunction

  // Host port error responses
  logic    r_error;
  logic    b_error;
  access_e r_kind;
  access_e b_kind;

  assign r_error = m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00;
  assign b_error = m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00;
  assign r_kind  = read_kind(m_axi_rid);
  assign b_kind  = write_kind(m_axi_bid);

  covergroup cg_host_error with function sample (access_e sampled_kind, logic [1:0] sampled_resp);
    cp_kind: coverpoint sampled_kind {
      bins data_read = {ACCESS_DATA_READ};
      bins fetch = {ACCESS_FETCH};
      bins list = {ACCESS_LIST};
      bins data_write = {ACCESS_DATA_WRITE};
      bins cqe = {ACCESS_CQE};
      bins msix = {ACCESS_MSIX};
    }
    cp_resp: coverpoint sampled_resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    x_kind_resp: cross cp_kind, cp_resp;
  endgroup

  cg_host_error u_host_error = new;

  always @(posedge clk) begin
    if (rst_n && r_error) u_host_error.sample(r_kind, m_axi_rresp);
    if (rst_n && b_error) u_host_error.sample(b_kind, m_axi_bresp);
  end

  // Error and event records
  covergroup cg_record @(posedge clk iff (rst_n && err_valid && err_ready));
    cp_code: coverpoint err_record.code {
      bins db_range = {ERR_DB_RANGE};
      bins db_deleted = {ERR_DB_DELETED};
      bins db_value = {ERR_DB_VALUE};
      bins db_sq_overrun = {ERR_DB_SQ_OVERRUN};
      bins db_cq_overrun = {ERR_DB_CQ_OVERRUN};
      bins bar_access = {ERR_BAR_ACCESS};
      bins fetch_read = {ERR_FETCH_READ};
      bins entry_discarded = {ERR_ENTRY_DISCARDED};
      bins cmd_opcode = {ERR_CMD_OPCODE};
      bins cmd_field = {ERR_CMD_FIELD};
      bins cmd_namespace = {ERR_CMD_NAMESPACE};
      bins cmd_prp_offset = {ERR_CMD_PRP_OFFSET};
      bins cmd_length = {ERR_CMD_LENGTH};
      bins cmd_sq_deleting = {ERR_CMD_SQ_DELETING};
      bins list_read = {ERR_LIST_READ};
      bins list_entry = {ERR_LIST_ENTRY};
      bins data_read = {ERR_DATA_READ};
      bins data_write = {ERR_DATA_WRITE};
      bins d2h_closed = {ERR_D2H_CLOSED};
      bins d2h_excess = {ERR_D2H_EXCESS};
      bins cpl_tag = {ERR_CPL_TAG};
      bins cpl_stale = {ERR_CPL_STALE};
      bins cqe_write = {ERR_CQE_WRITE};
      bins msix_write = {ERR_MSIX_WRITE};
      bins cpl_cq_absent = {ERR_CPL_CQ_ABSENT};
      bins bme_blocked = {ERR_BME_BLOCKED};
      bins enabled = {EVT_ENABLED};
      bins enable_failed = {EVT_ENABLE_FAILED};
      bins disabled = {EVT_DISABLED};
      bins shutdown_done = {EVT_SHUTDOWN_DONE};
      bins shutdown_req = {EVT_SHUTDOWN_REQ};
      bins flr_done = {EVT_FLR_DONE};
    }
  endgroup

  cg_record u_record = new;

  // Queue sizes at create
  logic op_take;

  assign op_take = ctrl_qctx_op_valid && qctx_ctrl_op_ready;

  covergroup cg_queue_size @(posedge clk iff (rst_n && op_take &&
                                            (ctrl_qctx_op.op == QOP_CREATE_SQ ||
                                             ctrl_qctx_op.op == QOP_CREATE_CQ)));
    cp_kind: coverpoint ctrl_qctx_op.op {
      bins sq = {QOP_CREATE_SQ};
      bins cq = {QOP_CREATE_CQ};
    }
    cp_size: coverpoint ctrl_qctx_op.size_m1 {
      bins two = {1};
      bins up_to_16 = {[2 : 15]};
      bins up_to_64 = {[16 : 63]};
      bins up_to_256 = {[64 : 255]};
      bins up_to_4096 = {[256 : 4095]};
      bins above_4096 = {[4096 : 65534]};
      bins largest = {65535};
    }
    x_kind_size: cross cp_kind, cp_size;
  endgroup

  cg_queue_size u_queue_size = new;

  // Claim sizes and the ring start after a wrap
  covergroup cg_claim @(posedge clk iff (rst_n && qctx_fetch_claim_valid));
    cp_count: coverpoint qctx_fetch_claim.count {bins entries[] = {[1 : FETCH_MAX_ENTRIES]};}
    cp_admin: coverpoint qctx_fetch_claim.qid {bins admin = {0}; bins io = {[1 : 255]};}
    cp_ring_start: coverpoint qctx_fetch_claim.index {bins start = {0}; bins later = {[1 : 65535]};}
  endgroup

  cg_claim u_claim = new;

  // PRP shapes
  logic [HADDR_W-1:0] page_bytes;
  logic [HADDR_W-1:0] prp1_offset;
  logic [HADDR_W-1:0] prp2_offset;
  logic [HADDR_W-1:0] first_bytes;
  logic [HADDR_W-1:0] rest_bytes;
  logic [HADDR_W-1:0] list_entries;
  logic [HADDR_W-1:0] first_list_slots;
  logic [       1:0] prp_shape;
  logic [       1:0] list_end;
  logic              reg_take;

  localparam logic [1:0] SHAPE_ONE = 2'd0;
  localparam logic [1:0] SHAPE_TWO = 2'd1;
  localparam logic [1:0] SHAPE_LIST = 2'd2;
  localparam logic [1:0] LIST_END_INSIDE = 2'd0;
  localparam logic [1:0] LIST_END_LAST_SLOT = 2'd1;
  localparam logic [1:0] LIST_END_CHAINED = 2'd2;

  always_comb begin
    page_bytes = HADDR_W'(4096) << parse_walk_reg.mps;
    prp1_offset = parse_walk_reg.prp1 & (page_bytes - 1);
    prp2_offset = parse_walk_reg.prp2 & (page_bytes - 1);
    first_bytes = page_bytes - prp1_offset;
    rest_bytes = (HADDR_W'(parse_walk_reg.length) > first_bytes)
        ? HADDR_W'(parse_walk_reg.length) - first_bytes : '0;
    list_entries = (rest_bytes + page_bytes - 1) >> (12 + parse_walk_reg.mps);
    first_list_slots = (page_bytes - prp2_offset) >> 3;
    if (rest_bytes == '0) begin
      prp_shape = SHAPE_ONE;
    end else if (list_entries == HADDR_W'(1)) begin
      prp_shape = SHAPE_TWO;
    end else begin
      prp_shape = SHAPE_LIST;
    end
    if (list_entries < first_list_slots) begin
      list_end = LIST_END_INSIDE;
    end else if (list_entries == first_list_slots) begin
      list_end = LIST_END_LAST_SLOT;
    end else begin
      list_end = LIST_END_CHAINED;
    end
  end

  assign reg_take = parse_walk_reg_valid && walk_parse_reg_ready;

  covergroup cg_prp @(posedge clk iff (rst_n && reg_take && parse_walk_reg.length != '0));
    cp_page: coverpoint parse_walk_reg.mps {
      bins page_4k = {0};
      bins page_8k = {1};
      bins page_16k = {2};
      bins page_32k = {3};
      bins page_64k = {4};
    }
    cp_shape: coverpoint prp_shape {
      bins one_page = {SHAPE_ONE};
      bins prp2_page = {SHAPE_TWO};
      bins prp2_list = {SHAPE_LIST};
    }
    cp_prp1_offset: coverpoint prp1_offset {
      bins zero = {0};
      bins first_line = {[4 : 28]};
      bins mid_page = {[32 : 65531]};
    }
    x_page_shape: cross cp_page, cp_shape;
  endgroup

  cg_prp u_prp = new;

  covergroup cg_list @(posedge clk iff (rst_n && reg_take && parse_walk_reg.list));
    cp_prp2_offset: coverpoint prp2_offset {
      bins zero = {0};
      bins mid_page = {[8 : 65528]};
    }
    cp_end: coverpoint list_end {
      bins ends_early = {LIST_END_INSIDE};
      bins last_slot_data = {LIST_END_LAST_SLOT};
      bins chained = {LIST_END_CHAINED};
    }
    cp_page: coverpoint parse_walk_reg.mps {
      bins page_4k = {0};
      bins page_8k = {1};
      bins page_16k = {2};
      bins page_32k = {3};
      bins page_64k = {4};
    }
    x_end_page: cross cp_end, cp_page;
  endgroup

  cg_list u_list = new;

  // Completion posting
  c_cq_full: cover property (@(posedge clk) disable iff (!rst_n)
    qctx_cpl_post_rsp_valid && qctx_cpl_post_rsp.valid && qctx_cpl_post_rsp.full);
  c_cq_wrap: cover property (@(posedge clk) disable iff (!rst_n)
    qctx_cpl_post_rsp_valid && qctx_cpl_post_rsp.valid && !qctx_cpl_post_rsp.full &&
    !qctx_cpl_post_rsp.phase);

  // Controller state changes, with and without commands in flight
  logic busy;
  fn_state_e state_now[NUM_FUNCS];
  fn_state_e state_last[NUM_FUNCS];

  assign busy = parse_all_io_free != TAG_W'(IO_TAGS);

  function automatic logic [5:0] change_of(input fn_state_e from, input fn_state_e to);
    return {from, to};
  endfunction

  localparam logic [5:0] CHANGE_ENABLE = {STATE_OFF, STATE_READY};
  localparam logic [5:0] CHANGE_ENABLE_FAIL = {STATE_OFF, STATE_FAILED};
  localparam logic [5:0] CHANGE_FAILED_OFF = {STATE_FAILED, STATE_OFF};
  localparam logic [5:0] CHANGE_DISABLE_START = {STATE_READY, STATE_DISABLING};
  localparam logic [5:0] CHANGE_DISABLE_DONE = {STATE_DISABLING, STATE_OFF};
  localparam logic [5:0] CHANGE_SHUTDOWN_START = {STATE_READY, STATE_SHUTTING};
  localparam logic [5:0] CHANGE_SHUTDOWN_DONE = {STATE_SHUTTING, STATE_SHUT};
  localparam logic [5:0] CHANGE_SHUT_DISABLE = {STATE_SHUT, STATE_DISABLING};
  localparam logic [5:0] CHANGE_RESET_START = {STATE_READY, STATE_RESETTING};
  localparam logic [5:0] CHANGE_RESET_DONE = {STATE_RESETTING, STATE_OFF};

  covergroup cg_state with function sample (logic [5:0] sampled_change, logic sampled_traffic);
    cp_change: coverpoint sampled_change {
      bins enable = {CHANGE_ENABLE};
      bins enable_fail = {CHANGE_ENABLE_FAIL};
      bins failed_off = {CHANGE_FAILED_OFF};
      bins disable_start = {CHANGE_DISABLE_START};
      bins disable_done = {CHANGE_DISABLE_DONE};
      bins shutdown_start = {CHANGE_SHUTDOWN_START};
      bins shutdown_done = {CHANGE_SHUTDOWN_DONE};
      bins shut_disable = {CHANGE_SHUT_DISABLE};
      bins reset_start = {CHANGE_RESET_START};
      bins reset_done = {CHANGE_RESET_DONE};
    }
    cp_traffic: coverpoint sampled_traffic {bins idle = {0}; bins traffic = {1};}
    x_change_traffic: cross cp_change, cp_traffic;
  endgroup

  cg_state u_state = new;

  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_state
    assign state_now[f] = state_of(ctrl_all_fn_state[f], ctrl_regs_csts[f]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNCS; f++) state_last[f] <= STATE_OFF;
    end else begin
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (state_now[f] != state_last[f]) u_state.sample(change_of(state_last[f], state_now[f]), busy);
        state_last[f] <= state_now[f];
      end
    end
  end

  // Reset under traffic
  logic busy_before_reset;

  always @(posedge clk) begin
    busy_before_reset <= busy && rst_n;
  end

  c_reset_traffic: cover property (@(posedge clk) busy_before_reset && !rst_n);

  // Function grants of the SR-IOV build
  if (NUM_FUNCS > 1) begin : g_functions
    logic [FN_W-1:0] grant_fn;
    logic [FN_W-1:0] last_fn;
    logic            grant;
    logic            switched;

    assign grant = arb_qctx_claim_valid && qctx_arb_claim_ready;
    assign grant_fn = FN_W'(arb_qctx_claim_gq / GQ_W'(QUEUES_PER_FUNC));
    assign switched = grant_fn != last_fn;

    covergroup cg_fn_grant with function sample (logic [FN_W-1:0] sampled_fn, logic sampled_switch);
      cp_fn: coverpoint sampled_fn {bins fn[] = {[0 : NUM_FUNCS - 1]};}
      cp_switch: coverpoint sampled_switch {bins same = {1'b0}; bins other = {1'b1};}
    endgroup

    cg_fn_grant u_fn_grant = new;

    // Sample before last_fn takes this grant. A clocked covergroup saw last_fn after the update,
    // so it never found a switch.
    always @(posedge clk) begin
      if (rst_n && grant) u_fn_grant.sample(grant_fn, switched);
      if (grant) last_fn <= grant_fn;
    end
  end

endmodule

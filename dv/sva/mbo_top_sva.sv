// Top-level port checker

module mbo_top_sva
  import mbo_pkg::*;
#(
  parameter int NUM_FUNCS = PF_FUNCS
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  m_axi_awvalid,
  input logic                  m_axi_awready,
  input logic [HID_W-1:0]      m_axi_awid,
  input logic [HADDR_W-1:0]    m_axi_awaddr,
  input logic [HLEN_W-1:0]     m_axi_awlen,
  input logic [2:0]            m_axi_awsize,
  input logic [1:0]            m_axi_awburst,
  input logic [FN_W-1:0]       m_axi_awuser,
  input logic                  m_axi_wvalid,
  input logic                  m_axi_wready,
  input logic [HDATA_W-1:0]    m_axi_wdata,
  input logic [HSTRB_W-1:0]    m_axi_wstrb,
  input logic                  m_axi_wlast,
  input logic                  m_axi_bvalid,
  input logic                  m_axi_bready,
  input logic [HID_W-1:0]      m_axi_bid,
  input logic [1:0]            m_axi_bresp,
  input logic                  m_axi_arvalid,
  input logic                  m_axi_arready,
  input logic [HID_W-1:0]      m_axi_arid,
  input logic [HADDR_W-1:0]    m_axi_araddr,
  input logic [HLEN_W-1:0]     m_axi_arlen,
  input logic [2:0]            m_axi_arsize,
  input logic [1:0]            m_axi_arburst,
  input logic [FN_W-1:0]       m_axi_aruser,
  input logic                  m_axi_rvalid,
  input logic                  m_axi_rready,
  input logic [HID_W-1:0]      m_axi_rid,
  input logic [1:0]            m_axi_rresp,
  input logic                  m_axi_rlast,
  input logic                  s_axil_awvalid,
  input logic                  s_axil_awready,
  input logic [BAR_ADDR_W-1:0] s_axil_awaddr,
  input logic                  s_axil_wvalid,
  input logic                  s_axil_wready,
  input logic [BAR_DATA_W-1:0] s_axil_wdata,
  input logic [3:0]            s_axil_wstrb,
  input logic                  s_axil_bvalid,
  input logic                  s_axil_bready,
  input logic [1:0]            s_axil_bresp,
  input logic                  s_axil_arvalid,
  input logic                  s_axil_arready,
  input logic [BAR_ADDR_W-1:0] s_axil_araddr,
  input logic                  s_axil_rvalid,
  input logic                  s_axil_rready,
  input logic [BAR_DATA_W-1:0] s_axil_rdata,
  input logic [1:0]            s_axil_rresp,
  input logic                  cmd_valid,
  input logic                  cmd_ready,
  input mbo_cmd_t              cmd,
  input logic                  h2d_tvalid,
  input logic                  h2d_tready,
  input logic [HDATA_W-1:0]    h2d_tdata,
  input logic [HSTRB_W-1:0]    h2d_tkeep,
  input logic                  h2d_tlast,
  input logic [TAG_W-1:0]      h2d_tid,
  input logic                  h2d_tuser,
  input logic                  d2h_tvalid,
  input logic                  d2h_tready,
  input logic [HDATA_W-1:0]    d2h_tdata,
  input logic                  d2h_tlast,
  input logic [TAG_W-1:0]      d2h_tid,
  input logic                  mbx_valid,
  input logic                  mbx_ready,
  input mbo_mbx_t              mbx,
  input logic                  cpl_req_valid,
  input logic                  cpl_req_ready,
  input mbo_cpl_req_t          cpl_req,
  input logic                  fwc_req_valid,
  input logic                  fwc_req_ready,
  input mbo_fwc_req_t          fwc_req,
  input logic                  fwc_rsp_valid,
  input logic                  fwc_rsp_ready,
  input mbo_fwc_rsp_t          fwc_rsp,
  input logic                  err_valid,
  input logic                  err_ready,
  input mbo_err_rec_t          err_record
);

  /* verilator lint_off SYNCASYNCNET */

  // Cycles since reset release
  // The block acts from the third edge after rst_n rises, so checks of held outputs start there.
  logic [1:0] run_count;
  logic running;
  logic [1:0] reset_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_count <= '0;
    else if (run_count != 2'd3) run_count <= run_count + 2'd1;
  end
  assign running = run_count == 2'd3;

  // Edges seen in reset
  // Flops take their reset value at the first edge in reset, so the check starts at the second.
  initial reset_edges = 2'd0;
  always @(posedge clk) begin
    if (rst_n) reset_edges <= 2'd0;
    else if (reset_edges != 2'd3) reset_edges <= reset_edges + 2'd1;
  end

  // Stream state of the H2D command in progress
  logic h2d_open;
  logic [TAG_W-1:0] h2d_open_tid;
  logic h2d_open_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2d_open <= 1'b0;
      h2d_open_tid <= '0;
      h2d_open_error <= 1'b0;
    end else if (h2d_tvalid && h2d_tready) begin
      h2d_open <= !h2d_tlast;
      h2d_open_tid <= h2d_tid;
      h2d_open_error <= h2d_tuser && !h2d_tlast;
    end
  end

  // Control outputs low in reset
  always @(posedge clk) begin
    if (!rst_n && reset_edges >= 2'd2) begin
      a_reset_quiet :
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !s_axil_bvalid &&
              !s_axil_rvalid && !cmd_valid && !h2d_tvalid && !mbx_valid && !fwc_rsp_valid &&
              !err_valid)
      else $error("control output asserted during reset");
    end
  end

  // Valid held and payload stable until ready
  `define MBO_HOLD(name, valid, ready, payload) \
    a_``name``_held : assert property (@(posedge clk) disable iff (!rst_n) \
      (valid) && !(ready) |=> (valid)) else $error(`"name valid dropped before ready`"); \
    a_``name``_stable : assert property (@(posedge clk) disable iff (!rst_n) \
      (valid) && !(ready) |=> $stable(payload)) else $error(`"name payload changed while waiting`");

  `MBO_HOLD(host_aw, m_axi_awvalid, m_axi_awready,
            {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awuser})
  `MBO_HOLD(host_w, m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  `MBO_HOLD(host_ar, m_axi_arvalid, m_axi_arready,
            {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_aruser})
  `MBO_HOLD(host_r, m_axi_rvalid, m_axi_rready, {m_axi_rid, m_axi_rresp, m_axi_rlast})
  `MBO_HOLD(host_b, m_axi_bvalid, m_axi_bready, {m_axi_bid, m_axi_bresp})
  `MBO_HOLD(bar_aw, s_axil_awvalid, s_axil_awready, s_axil_awaddr)
  `MBO_HOLD(bar_w, s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb})
  `MBO_HOLD(bar_b, s_axil_bvalid, s_axil_bready, s_axil_bresp)
  `MBO_HOLD(bar_ar, s_axil_arvalid, s_axil_arready, s_axil_araddr)
  `MBO_HOLD(bar_r, s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp})
  `MBO_HOLD(cmd, cmd_valid, cmd_ready, cmd)
  `MBO_HOLD(h2d, h2d_tvalid, h2d_tready, {h2d_tdata, h2d_tkeep, h2d_tlast, h2d_tid, h2d_tuser})
  `MBO_HOLD(d2h, d2h_tvalid, d2h_tready, {d2h_tdata, d2h_tlast, d2h_tid})
  `MBO_HOLD(mbx, mbx_valid, mbx_ready, mbx)
  `MBO_HOLD(cpl, cpl_req_valid, cpl_req_ready, cpl_req)
  `MBO_HOLD(fwc_req, fwc_req_valid, fwc_req_ready, fwc_req)
  `MBO_HOLD(fwc_rsp, fwc_rsp_valid, fwc_rsp_ready, fwc_rsp)
  `MBO_HOLD(err, err_valid, err_ready, err_record)

  `undef MBO_HOLD

  // Response channels always taken
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> m_axi_rready && m_axi_bready)
  else $error("RREADY or BREADY low after reset");

  // Host burst shape
  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == HSIZE_BEAT && m_axi_arburst == 2'b01)
  else $error("AR size %0d burst %0d", m_axi_arsize, m_axi_arburst);

  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == HSIZE_BEAT && m_axi_awburst == 2'b01)
  else $error("AW size %0d burst %0d", m_axi_awsize, m_axi_awburst);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[4:0] == 0)
  else $error("ARADDR %h not 32-byte aligned", m_axi_araddr);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> {2'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen} < 9'd128)
  else $error("AR at %h, %0d beats, crosses 4 KiB", m_axi_araddr, m_axi_arlen + 1);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> {2'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen} < 9'd128)
  else $error("AW at %h, %0d beats, crosses 4 KiB", m_axi_awaddr, m_axi_awlen + 1);

  // Data bursts stay inside one 512-byte block
  a_ar_data_512 :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arid < HID_W'(ID_RD_NUM) |->
      {5'b0, m_axi_araddr[8:5]} + {1'b0, m_axi_arlen} < 9'd16)
  else $error("data read at %h, %0d beats, crosses 512 bytes", m_axi_araddr, m_axi_arlen + 1);

  a_aw_data_512 :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && m_axi_awid < HID_W'(ID_WR_NUM) |->
      {5'b0, m_axi_awaddr[8:5]} + {1'b0, m_axi_awlen} < 9'd16)
  else $error("data write at %h, %0d beats, crosses 512 bytes", m_axi_awaddr, m_axi_awlen + 1);

  // H2D beat shape
  a_h2d_keep_middle :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_tvalid && !h2d_tlast |-> h2d_tkeep == '1)
  else $error("H2D tkeep %h on a beat without tlast", h2d_tkeep);

  a_h2d_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_tvalid && h2d_tlast |-> h2d_tkeep != '0 && ((h2d_tkeep + 1'b1) & h2d_tkeep) == '0)
  else $error("H2D tkeep %h on a last beat is not a low mask", h2d_tkeep);

  a_h2d_same_tid :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_tvalid && h2d_open |-> h2d_tid == h2d_open_tid)
  else $error("H2D tid %0d inside the data of tid %0d", h2d_tid, h2d_open_tid);

  a_h2d_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_tvalid && h2d_open && h2d_open_error |-> h2d_tuser)
  else $error("H2D tuser cleared before tlast of tid %0d", h2d_tid);

  // Tags on the streams
  a_cmd_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd.tag < TAG_W'(IO_TAGS) && cmd.length <= LEN_W'(MAX_XFER_BYTES) &&
                  (FN_W + 1)'(cmd.fn) < (FN_W + 1)'(NUM_FUNCS))
  else $error("command tag %0d length %0d fn %0d", cmd.tag, cmd.length, cmd.fn);

  a_mbx_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    mbx_valid |-> mbx.tag >= TAG_W'(ADMIN_TAG_BASE) && mbx.tag < TAG_W'(num_tags_of(NUM_FUNCS)))
  else $error("mailbox tag %0d", mbx.tag);

  a_h2d_tid :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_tvalid |-> h2d_tid < TAG_W'(num_tags_of(NUM_FUNCS)))
  else $error("H2D tid %0d", h2d_tid);

  // Known control outputs
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, s_axil_bvalid, s_axil_rvalid,
                 s_axil_awready, s_axil_wready, s_axil_arready, cmd_valid, h2d_tvalid,
                 d2h_tready, mbx_valid, cpl_req_ready, fwc_req_ready, fwc_rsp_valid, err_valid}))
  else $error("control output unknown");

  /* verilator lint_on SYNCASYNCNET */

endmodule

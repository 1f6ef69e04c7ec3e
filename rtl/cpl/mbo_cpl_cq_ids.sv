// Completion engine CQE write IDs and retire

module mbo_cpl_cq_ids
  import mbo_pkg::*;
  import mbo_cpl_pkg::*;
#(
    localparam int CQE_IDS  = ID_CPL_NUM,
    localparam int CQE_ID_W = $clog2(CQE_IDS)
) (
    input logic clk,
    input logic rst_n,

    // CQE issue
    input  logic                            post_ids_issue,
    input  mbo_cpl_cqe_ent_t                post_ids_issue_ent,
    output logic                            ids_post_available,
    output logic             [CQE_ID_W-1:0] ids_post_next,

    // Discards without a CQE
    input  logic             post_ids_absent,
    input  logic             post_ids_absent_stale,
    input  mbo_cpl_cqe_ent_t post_ids_absent_ent,
    output logic             ids_post_done,
    output logic             ids_post_retire_load,

    // Host port B responses
    input logic   hport_cpl_b_valid,
    input mbo_b_t hport_cpl_b,

    // Finished completions
    output logic                      retire_valid,
    input  logic                      retire_ready,
    output logic                      retire_error,
    output logic                      retire_absent,
    output logic                      retire_stale,
    output logic          [TAG_W-1:0] retire_tag,
    output logic          [QID_W-1:0] retire_qid,
    output mbo_cqe_done_t             retire_cqe
);

  logic             [ CQE_IDS-1:0] id_busy;
  logic             [ CQE_IDS-1:0] id_done;
  logic             [ CQE_IDS-1:0] id_error;
  mbo_cpl_cqe_ent_t                id_ent         [CQE_IDS];
  logic                            id_available;
  logic             [CQE_ID_W-1:0] id_next;
  logic                            cqe_issue;
  logic                            absent_load;
  logic                            retire_load;
  logic                            done_any;
  logic             [CQE_ID_W-1:0] done_id;
  logic                            retire_valid_q;
  logic             [CQE_ID_W-1:0] b_index;

  assign cqe_issue            = post_ids_issue;
  assign absent_load          = post_ids_absent;
  assign retire_load          = !retire_valid_q || retire_ready;
  assign ids_post_available   = id_available;
  assign ids_post_next        = id_next;
  assign ids_post_done        = done_any;
  assign ids_post_retire_load = retire_load;

  assign b_index              = CQE_ID_W'(hport_cpl_b.id - HID_W'(ID_CPL_BASE));

  always_comb begin
    id_available = 1'b0;
    id_next      = '0;
    done_any     = 1'b0;
    done_id      = '0;
    for (int i = CQE_IDS - 1; i >= 0; i--) begin
      if (!id_busy[i]) begin
        id_available = 1'b1;
        id_next      = CQE_ID_W'(i);
      end
      if (id_done[i]) begin
        done_any = 1'b1;
        done_id  = CQE_ID_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy  <= '0;
      id_done  <= '0;
      id_error <= '0;
    end else begin
      for (int i = 0; i < CQE_IDS; i++) begin
        if (cqe_issue && id_next == CQE_ID_W'(i)) begin
          id_busy[i] <= 1'b1;
        end else if (retire_load && done_any && done_id == CQE_ID_W'(i)) begin
          id_busy[i] <= 1'b0;
          id_done[i] <= 1'b0;
        end
        if (hport_cpl_b_valid && b_index == CQE_ID_W'(i)) begin
          id_done[i]  <= 1'b1;
          id_error[i] <= hport_cpl_b.resp != RESP_OKAY;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_issue) begin
      id_ent[id_next] <= post_ids_issue_ent;
    end
  end

  // Retire register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_error   <= 1'b0;
      retire_absent  <= 1'b0;
      retire_stale   <= 1'b0;
      retire_tag     <= '0;
      retire_qid     <= '0;
      retire_cqe     <= '0;
    end else if (retire_load) begin
      retire_valid_q <= done_any || absent_load;
      if (done_any) begin
        retire_error  <= id_error[done_id];
        retire_absent <= 1'b0;
        retire_stale  <= 1'b0;
        retire_tag    <= id_ent[done_id].tag;
        retire_qid    <= id_ent[done_id].qid;
        retire_cqe    <= id_ent[done_id].cqe;
      end else if (absent_load) begin
        retire_error  <= 1'b0;
        retire_absent <= !post_ids_absent_stale;
        retire_stale  <= post_ids_absent_stale;
        retire_tag    <= post_ids_absent_ent.tag;
        retire_qid    <= post_ids_absent_ent.qid;
        retire_cqe    <= post_ids_absent_ent.cqe;
      end
    end
  end

  assign retire_valid = retire_valid_q;

endmodule

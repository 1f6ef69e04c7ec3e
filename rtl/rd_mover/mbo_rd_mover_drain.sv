// Read mover drain

module mbo_rd_mover_drain
  import mbo_pkg::*;
  import mbo_rd_mover_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queued commands
    input  logic             req_drain_command_valid,
    input  mbo_h2d_release_t req_drain_command,
    input  logic             tag_drain_head_stop_s0,
    output logic             drain_command_load,

    // Stops from the completion engine
    input logic     cpl_rd_stop_valid,
    input mbo_tag_t cpl_rd_stop,

    // Head slot
    input  logic                  slot_drain_head_valid,
    input  rd_slot_t              slot_drain_head_s0,
    input  logic                  slot_drain_head_done_s0,
    input  logic                  slot_drain_head_read_error_s0,
    input  logic                  slot_drain_head_dropped_s0,
    output logic                  drain_slot_read_s0,
    output logic                  drain_slot_entry_end_s0,
    output logic     [BEAT_W-1:0] drain_slot_entry_beat,
    output logic                  drain_slot_finish_s0,

    // Realignment and output
    input  logic     out_drain_room_s0,
    output rd_item_t drain_out_item_s0,

    // Read error reports
    output logic          rd_cpl_derr_valid,
    input  logic          cpl_rd_derr_ready,
    output mbo_data_err_t rd_cpl_derr,
    output logic          rd_err_valid,
    input  logic          err_rd_ready,
    output mbo_err_rec_t  rd_err_record
);

  logic                       cmd_active;
  logic     [      TAG_W-1:0] cmd_tag;
  logic     [       FN_W-1:0] cmd_fn;
  logic     [OUT_COUNT_W-1:0] cmd_out_total;
  logic     [OUT_COUNT_W-1:0] cmd_out_count;
  logic     [     LANE_W-1:0] cmd_tail_bytes;
  logic                       cmd_started;
  logic     [      ROT_W-1:0] cmd_rot;
  logic                       cmd_error;
  logic                       cmd_reported;
  logic                       cmd_filling;
  logic                       cmd_cut;
  logic                       cmd_stopped;
  logic                       head_stopped;
  logic                       head_known;
  logic     [     BEAT_W-1:0] entry_beat;
  logic                       cmd_load;
  logic                       cmd_finish;

  logic                       count_at_total;
  logic                       count_short_one;
  logic                       drain_go_s0;
  logic                       host_step_s0;
  logic                       host_item_s0;
  logic                       fill_item_s0;
  logic                       entry_end_s0;
  logic     [      ROT_W-1:0] item_rot_s0;
  logic                       item_emits_s0;
  logic                       item_error_s0;
  logic                       new_report_s0;
  logic     [OUT_COUNT_W-1:0] out_count_next_s0;
  logic                       filling_next_s0;
  logic                       cut_next_s0;
  logic                       cut_item_s0;
  logic                       cut_now_s0;
  // verilator lint_off UNUSEDSIGNAL
  // The head slot's tag is only compared with the command's by the bound assertions.
  rd_slot_t                   head_s0;
  // verilator lint_on UNUSEDSIGNAL
  logic                       head_done_s0;
  logic                       head_read_error_s0;
  logic                       head_dropped_s0;
  logic                       step_stopped_s0;

  assign head_s0 = slot_drain_head_s0;
  assign head_done_s0 = slot_drain_head_done_s0;
  assign head_read_error_s0 = slot_drain_head_read_error_s0;
  assign head_dropped_s0 = slot_drain_head_dropped_s0;

  // Compare the output count with the total ahead of the step
  assign count_at_total = cmd_out_count == cmd_out_total;
  assign count_short_one = cmd_out_count + 1'b1 == cmd_out_total;

  // Drain the head slot
  // An unaligned command spends one step filling the carry before its first output beat, and
  // a command whose data fit in as many host beats as stream beats takes one fill step at the
  // end to push out the carry. A stopped command sends no further data. Each of its slots is
  // retired in one step once its read has returned, and the cut beat follows the last one, so
  // the tag still has no read outstanding when its TLAST leaves. A slot whose read was dropped
  // holds no data, so the command is taken as stopped from that slot on.
  assign drain_go_s0 = cmd_active && out_drain_room_s0 && !rd_err_valid && !rd_cpl_derr_valid;
  assign cut_now_s0 = cmd_cut || cmd_stopped;
  assign host_step_s0 = drain_go_s0 && !cmd_filling && slot_drain_head_valid && head_done_s0;
  assign step_stopped_s0 = cmd_stopped || head_dropped_s0;
  assign host_item_s0 = host_step_s0 && !head_s0.fill && !step_stopped_s0;
  assign fill_item_s0 = drain_go_s0 && cmd_filling && (cut_now_s0 || !count_at_total);
  assign cut_item_s0 = fill_item_s0 && cut_now_s0;
  assign entry_end_s0 = host_step_s0 &&
      (head_s0.fill || step_stopped_s0 || BEAT_COUNT_W'(entry_beat) == head_s0.beats - 1'b1);
  assign item_rot_s0 = cmd_started ? cmd_rot : (host_item_s0 && head_s0.first) ? head_s0.rot : '0;
  assign item_emits_s0 = host_item_s0 ? (cmd_started || item_rot_s0 == '0) : fill_item_s0;
  assign item_error_s0 = cmd_error || cmd_stopped ||
      (host_step_s0 && (head_read_error_s0 || head_s0.fill));
  assign new_report_s0 = host_item_s0 && head_read_error_s0 && !cmd_reported;
  assign out_count_next_s0 = cmd_out_count + OUT_COUNT_W'(item_emits_s0);
  assign filling_next_s0 = cmd_filling || (entry_end_s0 && head_s0.last);
  assign cut_next_s0 = cmd_cut || (entry_end_s0 && head_s0.cut);
  assign cmd_finish = cmd_active && filling_next_s0 &&
      (cut_now_s0 ? cut_item_s0 : item_emits_s0 ? count_short_one : count_at_total);
  assign cmd_load = req_drain_command_valid && head_known && (!cmd_active || cmd_finish);

  assign drain_command_load = cmd_load;
  assign drain_slot_read_s0 = host_item_s0;
  assign drain_slot_entry_end_s0 = entry_end_s0;
  assign drain_slot_entry_beat = entry_beat;
  assign drain_slot_finish_s0 = cmd_finish;

  // Follow the stops of the queue head and the drained command
  // The head's stop is looked up a cycle ahead from a flop, so a command is loaded only once
  // its head has been seen for a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_known   <= 1'b0;
      head_stopped <= 1'b0;
      cmd_stopped  <= 1'b0;
    end else begin
      head_known   <= req_drain_command_valid && !cmd_load;
      head_stopped <= tag_drain_head_stop_s0;
      if (cmd_load) begin
        cmd_stopped <= head_stopped ||
            (cpl_rd_stop_valid && cpl_rd_stop.tag == req_drain_command.tag);
      end else if ((cpl_rd_stop_valid && cpl_rd_stop.tag == cmd_tag) ||
                   (host_step_s0 && head_dropped_s0)) begin
        cmd_stopped <= 1'b1;
      end
    end
  end

  always_comb begin
    drain_out_item_s0            = '0;
    drain_out_item_s0.valid      = host_item_s0 || fill_item_s0;
    drain_out_item_s0.read       = host_item_s0;
    drain_out_item_s0.error      = item_error_s0;
    drain_out_item_s0.emits      = item_emits_s0;
    drain_out_item_s0.last       = cut_item_s0 || (item_emits_s0 && count_short_one);
    drain_out_item_s0.rot        = item_rot_s0;
    drain_out_item_s0.tail_bytes = cmd_tail_bytes;
    drain_out_item_s0.tag        = cmd_tag;
  end

  // Track the drained command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_active     <= 1'b0;
      cmd_tag        <= '0;
      cmd_fn         <= '0;
      cmd_out_total  <= '0;
      cmd_out_count  <= '0;
      cmd_tail_bytes <= '0;
      cmd_started    <= 1'b0;
      cmd_rot        <= '0;
      cmd_error      <= 1'b0;
      cmd_reported   <= 1'b0;
      cmd_filling    <= 1'b0;
      cmd_cut        <= 1'b0;
      entry_beat     <= '0;
    end else if (cmd_load) begin
      cmd_active <= 1'b1;
      cmd_tag <= req_drain_command.tag;
      cmd_fn <= req_drain_command.fn;
      cmd_out_total  <= OUT_COUNT_W'(req_drain_command.length[LEN_W-1:LANE_W]) +
          OUT_COUNT_W'(req_drain_command.length[LANE_W-1:0] != '0);
      cmd_out_count <= '0;
      cmd_tail_bytes <= req_drain_command.length[LANE_W-1:0];
      cmd_started <= 1'b0;
      cmd_rot <= '0;
      cmd_error <= 1'b0;
      cmd_reported <= 1'b0;
      cmd_filling <= 1'b0;
      cmd_cut <= 1'b0;
      entry_beat <= '0;
    end else if (cmd_finish) begin
      cmd_active <= 1'b0;
    end else begin
      if (host_item_s0) begin
        cmd_started <= 1'b1;
        cmd_rot     <= item_rot_s0;
      end
      cmd_out_count <= out_count_next_s0;
      cmd_error     <= item_error_s0;
      cmd_reported  <= cmd_reported || new_report_s0;
      cmd_filling   <= filling_next_s0;
      cmd_cut       <= cut_next_s0;
      if (entry_end_s0) begin
        entry_beat <= '0;
      end else if (host_item_s0) begin
        entry_beat <= entry_beat + 1'b1;
      end
    end
  end

  // Report a read error once per command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_valid      <= 1'b0;
      rd_err_record     <= '0;
      rd_cpl_derr_valid <= 1'b0;
      rd_cpl_derr       <= '0;
    end else begin
      if (new_report_s0) begin
        rd_err_valid            <= 1'b1;
        rd_err_record           <= '0;
        rd_err_record.code      <= ERR_DATA_READ;
        rd_err_record.fn        <= cmd_fn;
        rd_err_record.tag       <= cmd_tag;
        rd_err_record.tag_valid <= 1'b1;
      end else if (err_rd_ready) begin
        rd_err_valid <= 1'b0;
      end
      if (new_report_s0) begin
        rd_cpl_derr_valid <= 1'b1;
        rd_cpl_derr.tag   <= cmd_tag;
        rd_cpl_derr.kind  <= DERR_TRANSFER;
      end else if (cpl_rd_derr_ready) begin
        rd_cpl_derr_valid <= 1'b0;
      end
    end
  end

endmodule

// Offer stage with hand-over at a disable

module mbo_cmd_parse_offer
  import mbo_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Current epoch of every function
    input logic [MAX_FUNCS-1:0][EPOCH_W-1:0] fn_epoch,

    // Released entry
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    input  logic [   FN_W-1:0] in_fn,
    input  logic [EPOCH_W-1:0] in_epoch,

    // Offered entry
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    // Tag leaves the front end
    output logic hand
);

  typedef struct packed {
    logic [FN_W-1:0]    fn;
    logic [EPOCH_W-1:0] epoch;
    logic [WIDTH-1:0]   data;
  } stage_t;

  stage_t stage_in;
  stage_t stage;
  logic   disabled;
  logic   handed;

  // Hold one entry with the epoch of its release
  // A one-entry stage keeps a second entry from waiting behind the offered one, where a disable
  // could no longer withdraw it.
  assign stage_in = '{fn: in_fn, epoch: in_epoch, data: in_data};

  mbo_reg_slice #(
      .WIDTH($bits(stage_t))
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (stage_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (stage)
  );

  assign out_data = stage.data;

  // Hand over the offered entry when its function begins a disable
  // The offer cannot be withdrawn, so the tag leaves the front end at once and its completion
  // later finds the stale mark. The flag keeps the handshake from counting the tag again.
  assign disabled = fn_epoch[stage.fn] != stage.epoch;
  assign hand = out_valid && !handed && (out_ready || disabled);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed <= 1'b0;
    end else if (out_valid && out_ready) begin
      handed <= 1'b0;
    end else if (hand) begin
      handed <= 1'b1;
    end
  end

endmodule

// Outstanding accesses per ID

module mbo_host_port_ids
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [  HID_W-1:0] push_id,
    input  logic [   FN_W-1:0] push_fn,
    input  logic               cancel_valid,
    input  logic [  HID_W-1:0] cancel_id,
    input  logic               pop_valid,
    input  logic [  HID_W-1:0] pop_id,
    output logic [   FN_W-1:0] pop_fn,
    output logic [NUM_IDS-1:0] id_full,
    output logic [NUM_IDS-1:0] id_empty
);

  localparam int SLOT_W = $clog2(ID_DEPTH);
  localparam int COUNT_W = $clog2(ID_DEPTH + 1);

  logic [COUNT_W-1:0] id_count[NUM_IDS];

  // Count accesses per ID
  // A cancel takes back the youngest push of its ID and never comes with a push of that ID.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        id_count[id] <= '0;
      end
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if ((push_valid && push_id == HID_W'(id)) || (pop_valid && pop_id == HID_W'(id))
            || (cancel_valid && cancel_id == HID_W'(id))) begin
          id_count[id] <= id_count[id] + COUNT_W'(push_valid && push_id == HID_W'(id))
              - COUNT_W'(pop_valid && pop_id == HID_W'(id))
              - COUNT_W'(cancel_valid && cancel_id == HID_W'(id));
        end
      end
    end
  end

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_flags
    assign id_full[id]  = id_count[id] == COUNT_W'(ID_DEPTH);
    assign id_empty[id] = id_count[id] == '0;
  end

  // Remember the function of each access in ID order
  if (NUM_FUNCS > 1) begin : g_fn
    logic [  FN_W-1:0] fn_memory [NUM_IDS] [ID_DEPTH];
    logic [SLOT_W-1:0] write_slot[NUM_IDS];
    logic [SLOT_W-1:0] read_slot [NUM_IDS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int id = 0; id < NUM_IDS; id++) begin
          write_slot[id] <= '0;
          read_slot[id]  <= '0;
        end
      end else begin
        if (cancel_valid) begin
          write_slot[cancel_id] <= write_slot[cancel_id] - 1'b1;
        end
        if (push_valid) begin
          write_slot[push_id] <= write_slot[push_id] + 1'b1;
        end
        if (pop_valid) begin
          read_slot[pop_id] <= read_slot[pop_id] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push_valid) begin
        fn_memory[push_id][write_slot[push_id]] <= push_fn;
      end
    end

    assign pop_fn = fn_memory[pop_id][read_slot[pop_id]];

  end else begin : g_single
    logic unused_fn;

    assign unused_fn = ^push_fn;
    assign pop_fn    = '0;
  end

endmodule

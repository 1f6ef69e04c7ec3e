// Dispatch queue with stale drain

module mbo_cmd_parse_queue
  import mbo_pkg::*;
  import mbo_cmd_parse_pkg::*;
#(
    parameter  int DEPTH     = 6,
    parameter  int NUM_FUNCS = 1,
    localparam int COUNT_W   = $clog2(DEPTH + 1),
    localparam int SLOT_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Current epoch of every function
    input logic [MAX_FUNCS-1:0][EPOCH_W-1:0] fn_epoch,

    // Checked entries
    input  logic        in_valid,
    output logic        in_ready,
    input  parse_disp_t in_data,

    // Head entry
    output logic        head_valid,
    input  logic        head_pop,
    output parse_disp_t head,
    output logic        head_old,

    // Stale entries behind the head
    output logic                     drain_valid,
    output mbo_tag_free_t            drain_free,
    input  logic                     drain_ready,
    output logic                     drain_done,
    output logic          [FN_W-1:0] drain_fn,

    // Slot returned to the parser front
    output logic               slot_return,
    output logic [COUNT_W-1:0] count
);

  // Packed so that synthesis keeps the slots in flops, because the flow refuses an inferred
  // memory of this size
  parse_disp_t [ DEPTH-1:0] memory;
  logic        [SLOT_W-1:0] write_pointer;
  logic        [SLOT_W-1:0] read_pointer;
  logic        [ DEPTH-1:0] slot_used;
  logic        [ DEPTH-1:0] slot_dead;
  logic        [ DEPTH-1:0] slot_stale;
  logic        [ DEPTH-1:0] drain_candidate;
  logic        [SLOT_W-1:0] drain_slot;
  logic                     head_dead;
  logic                     push;
  logic                     pop;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Push and pop
  // A head that was drained leaves on its own in one cycle.
  assign in_ready    = count != COUNT_W'(DEPTH);
  assign push        = in_valid && in_ready;
  assign head_dead   = slot_dead[read_pointer];
  assign head_valid  = (count != '0) && !head_dead;
  assign head        = memory[read_pointer];
  assign pop         = (count != '0) && (head_dead || head_pop);
  assign slot_return = pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push) begin
        write_pointer <= next_slot(write_pointer);
      end
      if (pop) begin
        read_pointer <= next_slot(read_pointer);
      end
      if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      memory[write_pointer] <= in_data;
    end
  end

  // Check the head against the epoch of its function
  // The function state arrives late in the cycle. With more than one function each slot keeps
  // its function one-hot from the push, so the check is an AND-OR of the epoch compares instead
  // of a compare behind a function select.
  if (NUM_FUNCS > 1) begin : g_head_hot
    logic [DEPTH-1:0][MAX_FUNCS-1:0] slot_fn_hot;
    logic [MAX_FUNCS-1:0]            head_fn_hot;
    logic [MAX_FUNCS-1:0]            epoch_moved;

    always_ff @(posedge clk) begin
      if (push) begin
        slot_fn_hot[write_pointer] <= MAX_FUNCS'(1) << in_data.fn;
      end
    end

    always_comb begin
      for (int f = 0; f < MAX_FUNCS; f++) begin
        epoch_moved[f] = fn_epoch[f] != head.epoch;
      end
    end

    assign head_fn_hot = slot_fn_hot[read_pointer];
    assign head_old = !head.discard && (|(head_fn_hot & epoch_moved));
  end else begin : g_head_index
    assign head_old = !head.discard && (fn_epoch[head.fn] != head.epoch);
  end

  // Mark stale slots
  // The epoch compare is registered off the head path, so a slot written in this cycle is
  // judged from the next one. A stale head is still closed by the head steps, and a discarded
  // entry keeps its place because it owns no tag and still sends its record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used  <= '0;
      slot_dead  <= '0;
      slot_stale <= '0;
    end else begin
      for (int s = 0; s < DEPTH; s++) begin
        logic write_here;
        logic read_here;
        logic drain_here;
        write_here = push && (write_pointer == SLOT_W'(s));
        read_here  = pop && (read_pointer == SLOT_W'(s));
        drain_here = drain_done && (drain_slot == SLOT_W'(s));
        slot_stale[s] <= !write_here && !memory[s].discard
            && (fn_epoch[memory[s].fn] != memory[s].epoch);
        if (write_here || read_here) begin
          slot_used[s] <= write_here;
        end
        if (write_here || read_here || drain_here) begin
          slot_dead[s] <= drain_here;
        end
      end
    end
  end

  // Pick the lowest stale slot other than the head
  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      drain_candidate[s] = slot_used[s] && slot_stale[s] && !slot_dead[s]
          && (read_pointer != SLOT_W'(s));
    end
    drain_slot = '0;
    for (int s = DEPTH - 1; s >= 0; s--) begin
      if (drain_candidate[s]) begin
        drain_slot = SLOT_W'(s);
      end
    end
  end

  // Close the tag of the picked entry
  assign drain_valid = |drain_candidate;
  assign drain_free  = '{tag: memory[drain_slot].tag, fn: memory[drain_slot].fn};
  assign drain_fn    = memory[drain_slot].fn;
  assign drain_done  = drain_valid && drain_ready;

endmodule

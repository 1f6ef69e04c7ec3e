// Coalescing cover points

module mbo_intr_coalesce_cov (
    input logic clk,
    input logic rst_n,

    input logic valid_s2,
    input logic tick_s2,
    input logic immediate_s2,
    input logic stopped_s2,
    input logic due_valid,
    input logic counted_s2
);

  logic event_s2;

  assign event_s2 = valid_s2 && !tick_s2;

  // Reasons for a due vector
  c_due_immediate: cover property (@(posedge clk) disable iff (!rst_n)
    due_valid && !tick_s2 && immediate_s2);
  c_due_threshold: cover property (@(posedge clk) disable iff (!rst_n)
    due_valid && !tick_s2 && !immediate_s2);
  c_due_time: cover property (@(posedge clk) disable iff (!rst_n)
    due_valid && tick_s2);

  // Aggregation without a message
  c_event_counted: cover property (@(posedge clk) disable iff (!rst_n)
    event_s2 && !immediate_s2 && !due_valid && !stopped_s2);
  c_tick_aged: cover property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && tick_s2 && counted_s2 && !due_valid && !stopped_s2);

  // Operations of a stopping function
  c_event_stopped: cover property (@(posedge clk) disable iff (!rst_n)
    event_s2 && stopped_s2);

endmodule

// Free list with fresh fill

module mbo_cmd_parse_free_list #(
    parameter  int DEPTH   = 32,
    localparam int WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               alloc,
    output logic               alloc_ready,
    output logic [  WIDTH-1:0] alloc_value,
    input  logic               free_valid,
    input  logic [  WIDTH-1:0] free_value,
    output logic               free_ready,
    output logic [COUNT_W-1:0] fresh_count,
    output logic [COUNT_W-1:0] fifo_count
);

  logic             fresh_left;
  logic             fifo_out_valid;
  logic [WIDTH-1:0] fifo_out_data;

  // Hand out never-used values first
  // Counting through unused values replaces a reset sweep of the FIFO RAM.
  assign fresh_left  = fresh_count != COUNT_W'(DEPTH);
  assign alloc_ready = fresh_left || fifo_out_valid;
  assign alloc_value = fresh_left ? WIDTH'(fresh_count) : fifo_out_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_count <= '0;
    end else if (alloc && fresh_left) begin
      fresh_count <= fresh_count + 1'b1;
    end
  end

  // Returned values
  mbo_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (free_ready),
      .in_data  (free_value),
      .out_valid(fifo_out_valid),
      .out_ready(alloc && !fresh_left),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

endmodule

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
    output logic               fill_valid,
    output logic [  WIDTH-1:0] fill_value,
    input  logic               free_valid,
    input  logic [  WIDTH-1:0] free_value,
    output logic               free_ready,
    output logic [COUNT_W-1:0] fresh_count,
    output logic [COUNT_W-1:0] fifo_count
);

  logic             fresh_left;
  logic             head_load;
  logic             fifo_out_valid;
  logic [WIDTH-1:0] fifo_out_data;

  // Hand out never-used values first
  // Counting through unused values replaces a reset sweep of the FIFO RAM.
  assign fresh_left = fresh_count != COUNT_W'(DEPTH);
  assign fill_valid = fresh_left || fifo_out_valid;
  assign fill_value = fresh_left ? WIDTH'(fresh_count) : fifo_out_data;

  // Refill the head register when it is empty or taken
  // Allocation reads only the head register, which keeps the FIFO read mux off the tag path.
  assign head_load  = fill_valid && (!alloc_ready || alloc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready <= 1'b0;
    end else if (head_load || alloc) begin
      alloc_ready <= head_load;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      alloc_value <= fill_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_count <= '0;
    end else if (head_load && fresh_left) begin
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
      .out_ready(head_load && !fresh_left),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

endmodule

// Synchronous fall-through FIFO

module mbo_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int POINTER_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;

  logic push;
  logic pop;

  function automatic logic [POINTER_WIDTH-1:0] next_pointer(
      input logic [POINTER_WIDTH-1:0] pointer);
    return (pointer == POINTER_WIDTH'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign in_ready = count != COUNT_WIDTH'(DEPTH);
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  // Track occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  // Store entries in flops
  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flop
    logic [        WIDTH-1:0] memory        [DEPTH];
    logic [POINTER_WIDTH-1:0] write_pointer;
    logic [POINTER_WIDTH-1:0] read_pointer;

    // Advance pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer <= '0;
        read_pointer  <= '0;
      end else begin
        if (push) begin
          write_pointer <= next_pointer(write_pointer);
        end
        if (pop) begin
          read_pointer <= next_pointer(read_pointer);
        end
      end
    end

    // Write entry
    always_ff @(posedge clk) begin
      if (push) begin
        memory[write_pointer] <= in_data;
      end
    end

    assign out_valid = count != '0;
    assign out_data  = memory[read_pointer];

  end else begin : g_ram
    // Store entries in RAM behind a prefetch stage
    localparam int PREFETCH_DEPTH = 3;
    localparam int PREFETCH_WIDTH = 2;

    logic [ POINTER_WIDTH-1:0] write_pointer;
    logic [ POINTER_WIDTH-1:0] read_pointer;
    logic [   COUNT_WIDTH-1:0] ram_count;
    logic                      ram_empty;
    logic                      ram_write;
    logic                      ram_read;
    logic [         WIDTH-1:0] ram_rdata_s1;
    logic                      ram_read_s1;
    logic [PREFETCH_WIDTH-1:0] prefetch_count;
    logic [         WIDTH-1:0] prefetch_data    [PREFETCH_DEPTH];
    logic [  PREFETCH_WIDTH:0] prefetch_pending;
    logic                      prefetch_room;
    logic                      bypass;
    logic [PREFETCH_WIDTH-1:0] fill_index;
    logic [PREFETCH_WIDTH-1:0] bypass_index;

    // Route each push and read from state only
    // Entries stay in order because the bypass is only taken while the RAM is empty, and
    // the room check counts the read in flight so the prefetch stage never overflows.
    assign ram_empty        = ram_count == '0;
    assign prefetch_pending = {1'b0, prefetch_count} + (PREFETCH_WIDTH + 1)'(ram_read_s1);
    assign prefetch_room    = prefetch_pending < (PREFETCH_WIDTH + 1)'(PREFETCH_DEPTH);
    assign bypass           = push && ram_empty && prefetch_room;
    assign ram_write        = push && !bypass;
    assign ram_read         = !ram_empty && prefetch_room;

    mbo_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .re   (ram_read),
        .raddr(read_pointer),
        .rdata(ram_rdata_s1),
        .we   (ram_write),
        .waddr(write_pointer),
        .wdata(in_data)
    );

    // Advance RAM pointers and occupancy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer <= '0;
        read_pointer  <= '0;
        ram_count     <= '0;
        ram_read_s1   <= 1'b0;
      end else begin
        if (ram_write) begin
          write_pointer <= next_pointer(write_pointer);
        end
        if (ram_read) begin
          read_pointer <= next_pointer(read_pointer);
        end
        if (ram_write != ram_read) begin
          ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
        end
        ram_read_s1 <= ram_read;
      end
    end

    // Count prefetched entries
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_count <= '0;
      end else if (pop || ram_read_s1 || bypass) begin
        prefetch_count <= prefetch_count - PREFETCH_WIDTH'(pop) + PREFETCH_WIDTH'(ram_read_s1)
            + PREFETCH_WIDTH'(bypass);
      end
    end

    // Shift toward the head and fill behind the survivors
    // RAM data is older than a bypassed push, so it takes the lower slot when both land.
    assign fill_index   = prefetch_count - PREFETCH_WIDTH'(pop);
    assign bypass_index = fill_index + PREFETCH_WIDTH'(ram_read_s1);

    for (genvar i = 0; i < PREFETCH_DEPTH; i++) begin : g_prefetch
      logic             load;
      logic [WIDTH-1:0] load_data;
      logic             shift;
      logic [WIDTH-1:0] shift_data;

      if (i < PREFETCH_DEPTH - 1) begin : g_shift
        assign shift      = pop;
        assign shift_data = prefetch_data[i+1];
      end else begin : g_tail
        assign shift      = 1'b0;
        assign shift_data = '0;
      end

      always_comb begin
        load      = shift;
        load_data = shift_data;
        if (ram_read_s1 && fill_index == PREFETCH_WIDTH'(i)) begin
          load      = 1'b1;
          load_data = ram_rdata_s1;
        end else if (bypass && bypass_index == PREFETCH_WIDTH'(i)) begin
          load      = 1'b1;
          load_data = in_data;
        end
      end

      always_ff @(posedge clk) begin
        if (load) begin
          prefetch_data[i] <= load_data;
        end
      end
    end

    assign out_valid = prefetch_count != '0;
    assign out_data  = prefetch_data[0];
  end

endmodule

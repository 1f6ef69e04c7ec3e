// Two-port RAM

module mbo_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  // A read of the address written in the same cycle returns the old data, so callers
  // must bypass the write data themselves.

  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int SHAPE_COUNT = 3;

  // List the macro shapes
  function automatic int shape_depth(input int shape);
    case (shape)
      0: return 128;  // fakeregfile_128x64
      1: return 32;  // fakeregfile_32x46
      default: return 64;  // fakeregfile_64x64
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    case (shape)
      0: return 64;
      1: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int ceil_div(input int numerator, input int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Take the fewest macros padding at most 25 percent, else the fewest padded bits
  function automatic int select_shape(input int depth, input int width);
    int     best_shape;
    int     best_tiles;
    longint best_bits;
    bit     best_fits;
    best_shape = 0;
    best_tiles = 0;
    best_bits  = 0;
    best_fits  = 1'b0;
    for (int shape = 0; shape < SHAPE_COUNT; shape++) begin
      int     tiles;
      longint bits;
      bit     fits;
      bit     better;
      tiles = ceil_div(depth, shape_depth(shape)) * ceil_div(width, shape_width(shape));
      bits  = longint'(tiles) * longint'(shape_depth(shape)) * longint'(shape_width(shape));
      fits  = 4 * bits <= 5 * longint'(depth) * longint'(width);
      if (shape == 0) begin
        better = 1'b1;
      end else if (fits != best_fits) begin
        better = fits;
      end else if (fits) begin
        better = (tiles < best_tiles) || (tiles == best_tiles && bits < best_bits);
      end else begin
        better = (bits < best_bits) || (bits == best_bits && tiles < best_tiles);
      end
      if (better) begin
        best_shape = shape;
        best_tiles = tiles;
        best_bits  = bits;
        best_fits  = fits;
      end
    end
    return best_shape;
  endfunction

  // Store words in flops or macros
  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= memory[raddr];
      end
    end

  end else begin : g_macro
    localparam int SHAPE = select_shape(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = shape_depth(SHAPE);
    localparam int MACRO_WIDTH = shape_width(SHAPE);
    localparam int MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
    localparam int BANKS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int SLICES = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int BANK_WIDTH = (BANKS > 1) ? ADDRESS_WIDTH - MACRO_ADDRESS_WIDTH : 1;
    localparam int PADDED_WIDTH = SLICES * MACRO_WIDTH;

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_raddr;
    logic [MACRO_ADDRESS_WIDTH-1:0] macro_waddr;
    logic [         BANK_WIDTH-1:0] read_bank;
    logic [         BANK_WIDTH-1:0] read_bank_s1;
    logic [         BANK_WIDTH-1:0] write_bank;
    logic [       PADDED_WIDTH-1:0] padded_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // The padding bits of the last slice are never read.
    logic [       PADDED_WIDTH-1:0] bank_rdata   [BANKS];
    logic [       PADDED_WIDTH-1:0] padded_rdata;
    // verilator lint_on UNUSEDSIGNAL

    // Split the addresses into bank and row
    if (BANKS > 1) begin : g_banked
      assign read_bank   = raddr[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign write_bank  = waddr[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign macro_raddr = raddr[MACRO_ADDRESS_WIDTH-1:0];
      assign macro_waddr = waddr[MACRO_ADDRESS_WIDTH-1:0];
    end else begin : g_single
      assign read_bank   = '0;
      assign write_bank  = '0;
      assign macro_raddr = MACRO_ADDRESS_WIDTH'(raddr);
      assign macro_waddr = MACRO_ADDRESS_WIDTH'(waddr);
    end

    assign padded_wdata = PADDED_WIDTH'(wdata);

    // Tile the macros
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic read_enable;
      logic write_enable;

      assign read_enable  = re && (read_bank == BANK_WIDTH'(b));
      assign write_enable = we && (write_bank == BANK_WIDTH'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        mbo_ram_1r1w_macro #(
            .SHAPE        (SHAPE),
            .ADDRESS_WIDTH(MACRO_ADDRESS_WIDTH),
            .DATA_WIDTH   (MACRO_WIDTH)
        ) u_tile (
            .clk  (clk),
            .re   (read_enable),
            .raddr(macro_raddr),
            .rdata(bank_rdata[b][s*MACRO_WIDTH+:MACRO_WIDTH]),
            .we   (write_enable),
            .waddr(macro_waddr),
            .wdata(padded_wdata[s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember the bank being read
    always_ff @(posedge clk) begin
      if (re) begin
        read_bank_s1 <= read_bank;
      end
    end

    // Select the read bank
    always_comb begin
      padded_rdata = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (read_bank_s1 == BANK_WIDTH'(b)) begin
          padded_rdata = padded_rdata | bank_rdata[b];
        end
      end
    end

    assign rdata = padded_rdata[WIDTH-1:0];
  end

endmodule

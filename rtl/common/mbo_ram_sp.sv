// Single-port RAM

module mbo_ram_sp
  import mbo_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int SHAPE_COUNT = 15;

  // List the macro shapes
  localparam ram_shape_table_t SHAPE_DEPTHS = '{
      0: 128,  // fakeram7_128x64
      1: 2048,  // fakeram7_2048x39
      2: 256,  // fakeram7_256x256
      3: 256,  // fakeram7_256x32
      4: 256,  // fakeram7_256x34
      5: 64,  // fakeram7_64x21
      6: 64,  // fakeram7_64x25
      7: 64,  // fakeram7_64x256
      8: 64,  // fakeram7_64x28
      9: 256,  // fakeram_256x128
      10: 256,  // fakeram_256x64
      11: 32,  // fakeram_32x46
      12: 512,  // fakeram_512x8
      13: 64,  // fakeram_64x20
      14: 64,  // fakeram_64x22
      default: 0
  };
  localparam ram_shape_table_t SHAPE_WIDTHS = '{
      0: 64,
      1: 39,
      2: 256,
      3: 32,
      4: 34,
      5: 21,
      6: 25,
      7: 256,
      8: 28,
      9: 128,
      10: 64,
      11: 46,
      12: 8,
      13: 20,
      14: 22,
      default: 0
  };

  // Store words in flops or macros
  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flop
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= memory[addr];
      end
    end

  end else begin : g_macro
    localparam int SHAPE = ram_select_shape(DEPTH, WIDTH, SHAPE_COUNT, SHAPE_DEPTHS, SHAPE_WIDTHS);
    localparam int MACRO_DEPTH = SHAPE_DEPTHS[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTHS[SHAPE];
    localparam int MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
    localparam int BANKS = ram_ceil_div(DEPTH, MACRO_DEPTH);
    localparam int SLICES = ram_ceil_div(WIDTH, MACRO_WIDTH);
    localparam int BANK_WIDTH = (BANKS > 1) ? ADDRESS_WIDTH - MACRO_ADDRESS_WIDTH : 1;
    localparam int PADDED_WIDTH = SLICES * MACRO_WIDTH;

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_addr;
    logic [         BANK_WIDTH-1:0] bank;
    logic [         BANK_WIDTH-1:0] bank_s1;
    logic [       PADDED_WIDTH-1:0] padded_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // The padding bits of the last slice are never read.
    logic [       PADDED_WIDTH-1:0] bank_rdata   [BANKS];
    logic [       PADDED_WIDTH-1:0] padded_rdata;
    // verilator lint_on UNUSEDSIGNAL

    // Split the address into bank and row
    if (BANKS > 1) begin : g_banked
      assign bank       = addr[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign macro_addr = addr[MACRO_ADDRESS_WIDTH-1:0];
    end else begin : g_single
      assign bank       = '0;
      assign macro_addr = MACRO_ADDRESS_WIDTH'(addr);
    end

    assign padded_wdata = PADDED_WIDTH'(wdata);

    // Tile the macros
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_enable;

      assign bank_enable = en && (bank == BANK_WIDTH'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        mbo_ram_sp_macro #(
            .SHAPE        (SHAPE),
            .ADDRESS_WIDTH(MACRO_ADDRESS_WIDTH),
            .DATA_WIDTH   (MACRO_WIDTH)
        ) u_tile (
            .clk  (clk),
            .ce   (bank_enable),
            .we   (we),
            .addr (macro_addr),
            .wdata(padded_wdata[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(bank_rdata[b][s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember the bank being read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        bank_s1 <= bank;
      end
    end

    // Select the read bank
    always_comb begin
      padded_rdata = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (bank_s1 == BANK_WIDTH'(b)) begin
          padded_rdata = padded_rdata | bank_rdata[b];
        end
      end
    end

    assign rdata = padded_rdata[WIDTH-1:0];
  end

endmodule

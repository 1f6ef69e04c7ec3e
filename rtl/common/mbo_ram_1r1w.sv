// Two-port RAM

module mbo_ram_1r1w
  import mbo_pkg::*;
#(
    parameter int DEPTH       = 64,
    parameter int WIDTH       = 32,
    parameter bit WRITE_STAGE = 1'b0,
    parameter int WRITE_GROUP = 8
) (
    input  logic                     clk,
    // Only the registered write port of a macro array uses the reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     rst_n = 1'b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  // A read of the address written in the same cycle returns the old data, so callers
  // must bypass the write data themselves. WRITE_STAGE moves the write into registers kept
  // per group of WRITE_GROUP banks and bypasses it to a read one cycle later, so the ports
  // behave the same either way.

  localparam int ADDRESS_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int SHAPE_COUNT = 3;

  // List the macro shapes
  localparam ram_shape_table_t SHAPE_DEPTHS = '{
      0: 128,  // fakeregfile_128x64
      1: 32,  // fakeregfile_32x46
      2: 64,  // fakeregfile_64x64
      default: 0
  };
  localparam ram_shape_table_t SHAPE_WIDTHS = '{0: 64, 1: 46, 2: 64, default: 0};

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
    localparam int SHAPE = ram_select_shape(DEPTH, WIDTH, SHAPE_COUNT, SHAPE_DEPTHS, SHAPE_WIDTHS);
    localparam int MACRO_DEPTH = SHAPE_DEPTHS[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTHS[SHAPE];
    localparam int MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
    localparam int BANKS = ram_ceil_div(DEPTH, MACRO_DEPTH);
    localparam int SLICES = ram_ceil_div(WIDTH, MACRO_WIDTH);
    localparam int BANK_WIDTH = (BANKS > 1) ? ADDRESS_WIDTH - MACRO_ADDRESS_WIDTH : 1;
    localparam int PADDED_WIDTH = SLICES * MACRO_WIDTH;

    localparam int GROUPS = ram_ceil_div(BANKS, WRITE_GROUP);

    logic [MACRO_ADDRESS_WIDTH-1:0] macro_raddr;
    logic [         BANK_WIDTH-1:0] read_bank;
    logic [         BANK_WIDTH-1:0] read_bank_s1;
    logic [       PADDED_WIDTH-1:0] padded_wdata;
    logic [             GROUPS-1:0] group_we;
    logic [      ADDRESS_WIDTH-1:0] group_waddr    [GROUPS];
    logic [       PADDED_WIDTH-1:0] group_wdata    [GROUPS];
    logic                           bypass_hit_s1;
    logic [              WIDTH-1:0] bypass_data_s1;
    // verilator lint_off UNUSEDSIGNAL
    // The padding bits of the last slice are never read.
    logic [       PADDED_WIDTH-1:0] bank_rdata     [ BANKS];
    logic [       PADDED_WIDTH-1:0] padded_rdata;
    // verilator lint_on UNUSEDSIGNAL

    // Split the read address into bank and row
    if (BANKS > 1) begin : g_banked
      assign read_bank   = raddr[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      assign macro_raddr = raddr[MACRO_ADDRESS_WIDTH-1:0];
    end else begin : g_single
      assign read_bank   = '0;
      assign macro_raddr = MACRO_ADDRESS_WIDTH'(raddr);
    end

    assign padded_wdata = PADDED_WIDTH'(wdata);

    // Drive the write port of each bank group
    if (WRITE_STAGE) begin : g_write_stage
      logic                     pending_we;
      logic [ADDRESS_WIDTH-1:0] pending_waddr;
      logic [        WIDTH-1:0] pending_wdata;

      // Register a copy of the write next to every group
      // The registered address and data reach the macro pins through an AND with the group's
      // write enable. A flop that drives a macro pin directly misses its 50 ps hold time at the
      // fast corner before clock tree synthesis, and the macro ignores both while not written.
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic                     group_hit;
        logic [ADDRESS_WIDTH-1:0] stage_waddr;
        logic [ PADDED_WIDTH-1:0] stage_wdata;

        if (BANKS > 1) begin : g_select
          logic [31:0] write_bank;

          logic        above_first;

          assign write_bank = 32'(waddr[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH]);
          if (g == 0) begin : g_first
            assign above_first = 1'b1;
          end else begin : g_later
            assign above_first = write_bank >= 32'(g * WRITE_GROUP);
          end
          assign group_hit = above_first && write_bank < 32'((g + 1) * WRITE_GROUP);
        end else begin : g_all
          assign group_hit = 1'b1;
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            group_we[g] <= 1'b0;
          end else begin
            group_we[g] <= we && group_hit;
          end
        end

        always_ff @(posedge clk) begin
          if (we && group_hit) begin
            stage_waddr <= waddr;
            stage_wdata <= padded_wdata;
          end
        end

        assign group_waddr[g] = stage_waddr & {ADDRESS_WIDTH{group_we[g]}};
        assign group_wdata[g] = stage_wdata & {PADDED_WIDTH{group_we[g]}};
      end

      // Keep the write for a read in the next cycle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_we <= 1'b0;
        end else begin
          pending_we <= we;
        end
      end

      always_ff @(posedge clk) begin
        if (we) begin
          pending_waddr <= waddr;
          pending_wdata <= wdata;
        end
      end

      always_ff @(posedge clk) begin
        if (re) begin
          bypass_hit_s1  <= pending_we && raddr == pending_waddr;
          bypass_data_s1 <= pending_wdata;
        end
      end
    end else begin : g_write_direct
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        assign group_we[g]    = we;
        assign group_waddr[g] = waddr;
        assign group_wdata[g] = padded_wdata;
      end

      assign bypass_hit_s1  = 1'b0;
      assign bypass_data_s1 = '0;
    end

    // Tile the macros
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      localparam int GROUP = b / WRITE_GROUP;

      logic                           read_enable;
      logic                           write_enable;
      logic [MACRO_ADDRESS_WIDTH-1:0] macro_waddr;

      assign read_enable = re && (read_bank == BANK_WIDTH'(b));

      if (BANKS > 1) begin : g_banked
        assign write_enable = group_we[GROUP] &&
            group_waddr[GROUP][ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH] == BANK_WIDTH'(b);
        assign macro_waddr = group_waddr[GROUP][MACRO_ADDRESS_WIDTH-1:0];
      end else begin : g_single
        assign write_enable = group_we[GROUP];
        assign macro_waddr  = MACRO_ADDRESS_WIDTH'(group_waddr[GROUP]);
      end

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
            .wdata(group_wdata[GROUP][s*MACRO_WIDTH+:MACRO_WIDTH])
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

    assign rdata = bypass_hit_s1 ? bypass_data_s1 : padded_rdata[WIDTH-1:0];
  end

endmodule

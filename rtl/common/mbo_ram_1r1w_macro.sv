// Two-port macro select

module mbo_ram_1r1w_macro #(
    parameter int SHAPE         = 0,
    parameter int ADDRESS_WIDTH = 7,
    parameter int DATA_WIDTH    = 64
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [ADDRESS_WIDTH-1:0] raddr,
    output logic [   DATA_WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [ADDRESS_WIDTH-1:0] waddr,
    input  logic [   DATA_WIDTH-1:0] wdata
);

  // Shape numbers follow the table in mbo_ram_1r1w
  if (SHAPE == 0) begin : g_fakeregfile_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1)
    );
  end else if (SHAPE == 1) begin : g_fakeregfile_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1)
    );
  end else begin : g_fakeregfile_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wen_in   (we),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1)
    );
  end

endmodule

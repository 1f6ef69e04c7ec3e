// Interrupt register window forwarding

module mbo_regs_window
  import mbo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Waiting accesses of the write and read stages
    input  logic                  wr_intr_want_s1,
    input  logic [      FN_W-1:0] wr_fn_s1,
    input  logic [BAR_ADDR_W-1:0] wr_addr_s1,
    input  logic [BAR_DATA_W-1:0] wr_data_s1,
    input  logic [           3:0] wr_strb_s1,
    input  logic                  rd_intr_want_s1,
    input  logic [      FN_W-1:0] rd_fn_s1,
    input  logic [BAR_ADDR_W-1:0] rd_addr_s1,
    output logic                  bar_start,
    output logic                  bar_pick_read,
    output logic                  bar_done_write,
    output logic                  bar_done_read,

    // Interrupt unit
    output logic         regs_intr_bar_valid,
    input  logic         intr_regs_bar_ready,
    output mbo_bar_req_t regs_intr_bar,
    input  logic         intr_regs_bar_rsp_valid
);

  typedef enum logic [1:0] {
    BAR_IDLE,
    BAR_REQUEST,
    BAR_WAIT
  } bar_state_e;

  bar_state_e bar_state;
  logic       bar_owner_read;
  logic       bar_prefer_read;
  logic       bar_done;

  // Forward one interrupt-window access at a time
  // Reads and writes take turns when both wait.
  assign bar_start = (bar_state == BAR_IDLE) && (wr_intr_want_s1 || rd_intr_want_s1);
  assign bar_pick_read = rd_intr_want_s1 && (!wr_intr_want_s1 || bar_prefer_read);
  assign bar_done = intr_regs_bar_rsp_valid
      && ((bar_state == BAR_WAIT) || ((bar_state == BAR_REQUEST) && intr_regs_bar_ready));
  assign bar_done_write = bar_done && !bar_owner_read;
  assign bar_done_read = bar_done && bar_owner_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_state       <= BAR_IDLE;
      bar_owner_read  <= 1'b0;
      bar_prefer_read <= 1'b0;
      regs_intr_bar   <= '0;
    end else begin
      case (bar_state)
        BAR_IDLE: begin
          if (bar_start) begin
            bar_state       <= BAR_REQUEST;
            bar_owner_read  <= bar_pick_read;
            bar_prefer_read <= !bar_pick_read;
            if (bar_pick_read) begin
              regs_intr_bar.write <= 1'b0;
              regs_intr_bar.fn    <= rd_fn_s1;
              regs_intr_bar.addr  <= rd_addr_s1;
              regs_intr_bar.wdata <= '0;
              regs_intr_bar.wstrb <= '0;
            end else begin
              regs_intr_bar.write <= 1'b1;
              regs_intr_bar.fn    <= wr_fn_s1;
              regs_intr_bar.addr  <= wr_addr_s1;
              regs_intr_bar.wdata <= wr_data_s1;
              regs_intr_bar.wstrb <= wr_strb_s1;
            end
          end
        end
        BAR_REQUEST: begin
          if (intr_regs_bar_ready) begin
            bar_state <= intr_regs_bar_rsp_valid ? BAR_IDLE : BAR_WAIT;
          end
        end
        BAR_WAIT: begin
          if (intr_regs_bar_rsp_valid) begin
            bar_state <= BAR_IDLE;
          end
        end
        default: bar_state <= BAR_IDLE;
      endcase
    end
  end

  assign regs_intr_bar_valid = bar_state == BAR_REQUEST;

endmodule

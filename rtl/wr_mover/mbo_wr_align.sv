// Write mover chunk buffer and realigner

module mbo_wr_align
  import mbo_pkg::*;
#(
    parameter  int CONTEXTS    = 8,
    parameter  int RING_BEATS  = 64,
    localparam int CTX_W       = $clog2(CONTEXTS),
    localparam int RING_W      = $clog2(RING_BEATS),
    localparam int DWORD_W     = $clog2(HBEAT_BYTES / 4),
    localparam int LANE_W      = $clog2(HBEAT_BYTES),
    localparam int OUT_BEATS_W = $clog2(CHUNK_BYTES / HBEAT_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // Buffer writes
    input logic               buf_write,
    input logic [  CTX_W-1:0] buf_write_ctx,
    input logic [ RING_W-1:0] buf_write_beat,
    input logic [HDATA_W-1:0] buf_write_data,

    // Descriptor in
    input  logic                   desc_valid,
    output logic                   desc_ready,
    input  logic                   desc_write,
    input  logic [      CTX_W-1:0] desc_ctx,
    input  logic [     LANE_W-1:0] desc_addr_lane,
    input  logic [     RING_W-1:0] desc_start_beat,
    input  logic [    DWORD_W-1:0] desc_start_dword,
    input  logic [OUT_BEATS_W-1:0] desc_beats_m1,
    input  logic [     LANE_W-1:0] desc_last_lane,

    // Host W beats
    output logic   w_valid,
    input  logic   w_ready,
    output mbo_w_t w_beat
);

  localparam int BANK_DEPTH = CONTEXTS * RING_BEATS / 2;
  localparam int BANK_ADDR_W = CTX_W + RING_W - 1;
  localparam int HALF_W = RING_W - 1;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int DWORD_BITS = 32;

  // One group per row of register-file macros (128 words deep)
  localparam int MACRO_DEPTH = 128;
  localparam int GROUPS = (BANK_DEPTH > MACRO_DEPTH) ? BANK_DEPTH / MACRO_DEPTH : 1;
  localparam int GROUP_DEPTH = BANK_DEPTH / GROUPS;
  localparam int ROW_W = $clog2(GROUP_DEPTH);
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Output beat metadata
  typedef struct packed {
    logic               swap;
    logic [DWORD_W-1:0] rotate;
    logic [LANE_W-1:0]  first_lane;
    logic [LANE_W-1:0]  last_lane;
    logic               last;
  } beat_meta_t;

  logic       [OUT_BEATS_W-1:0]              beat_index;
  logic                                      read_issue;
  logic                                      head_aligned;
  logic       [     RING_W-1:0]              read_beat;
  // The row add wraps inside the context, so only the odd address gives the group.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [BANK_ADDR_W-1:0]              even_read_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [BANK_ADDR_W-1:0]              odd_read_addr;
  logic       [    GROUP_W-1:0]              read_group;
  logic       [     GROUPS-1:0]              read_group_s0;
  logic       [     GROUPS-1:0]              read_group_s1;
  logic       [     GROUPS-1:0][  ROW_W-1:0] even_row_s1;
  logic       [     GROUPS-1:0][  ROW_W-1:0] odd_row_s1;
  logic       [    GROUP_W-1:0]              group_s1;
  logic       [    GROUP_W-1:0]              group_s2;
  logic       [     GROUPS-1:0][HDATA_W-1:0] even_rdata_s2;
  logic       [     GROUPS-1:0][HDATA_W-1:0] odd_rdata_s2;
  logic       [    HDATA_W-1:0]              even_beat_s2;
  logic       [    HDATA_W-1:0]              odd_beat_s2;
  beat_meta_t                                meta_s0;
  beat_meta_t                                meta_s1;
  beat_meta_t                                meta_s2;
  // The bank swap is spent at s3, the rest of the fields travel on.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_meta_t                                meta_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      valid_s1;
  logic                                      valid_s2;
  logic                                      valid_s3;
  logic       [    HDATA_W-1:0]              low_s3;
  logic       [    HDATA_W-1:0]              high_s3;
  logic       [OUT_COUNT_W-1:0]              out_count;
  // The read credit keeps room for every beat in flight, so the push never waits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      out_credit;
  mbo_w_t                                    out_in;
  logic       [BANK_ADDR_W-1:0]              write_addr;
  logic       [    GROUP_W-1:0]              write_group;
  logic       [     GROUPS-1:0]              write_even_s1;
  logic       [     GROUPS-1:0]              write_odd_s1;
  logic       [      ROW_W-1:0]              write_row_s1;
  logic       [    HDATA_W-1:0]              write_data_s1;

  // Read a beat pair once the output queue has room for it
  assign out_credit = (out_count + OUT_COUNT_W'(valid_s1) + OUT_COUNT_W'(valid_s2) +
      OUT_COUNT_W'(valid_s3)) < OUT_COUNT_W'(OUT_DEPTH);
  assign read_issue = desc_valid && desc_write && out_credit;
  assign desc_ready = desc_valid && (!desc_write || (read_issue && beat_index == desc_beats_m1));

  // Start one beat early when the host lane is ahead of the buffer lane
  // Ring positions wrap inside the context, and the beat before a chunk or after its end is
  // read only for lanes that the strobes mask.
  assign head_aligned = desc_start_dword >= desc_addr_lane[LANE_W-1:2];
  assign read_beat = desc_start_beat + RING_W'(beat_index) - RING_W'(!head_aligned);
  assign odd_read_addr = {desc_ctx, read_beat[RING_W-1:1]};
  assign even_read_addr = {desc_ctx, read_beat[RING_W-1:1] + HALF_W'(read_beat[0])};

  assign meta_s0 = '{
          swap: read_beat[0],
          rotate: desc_start_dword - desc_addr_lane[LANE_W-1:2],
          first_lane: (beat_index == '0) ? desc_addr_lane : '0,
          last_lane: (beat_index == desc_beats_m1) ? desc_last_lane : '1,
          last: beat_index == desc_beats_m1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (read_issue) begin
      beat_index <= (beat_index == desc_beats_m1) ? '0 : beat_index + 1'b1;
    end
  end

  // Pick the macro group of the read
  // Both beats of a pair sit in the same context, so they share one group.
  if (GROUPS > 1) begin : g_read_groups
    assign read_group = odd_read_addr[BANK_ADDR_W-1-:GROUP_W];
  end else begin : g_read_group
    assign read_group = '0;
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_read_select
    assign read_group_s0[g] = read_issue && read_group == GROUP_W'(g);
  end

  // Register the read address next to each macro group
  // The row add and its fan-out to every macro of a bank would otherwise sit between the W queue
  // and the macro pins, so the read is issued one cycle after the pick. The descriptor's beats are
  // released at the pick, which is safe because ring room is registered and a released beat is
  // written again no sooner than three cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_group_s1 <= '0;
    end else begin
      read_group_s1 <= read_group_s0;
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_read_row
    always_ff @(posedge clk) begin
      if (read_group_s0[g]) begin
        even_row_s1[g] <= even_read_addr[ROW_W-1:0];
        odd_row_s1[g]  <= odd_read_addr[ROW_W-1:0];
      end
    end
  end

  // Register the ring write
  // The write lands a cycle late, which is safe because a beat is read only after its chunk
  // has been asked of the walker.
  assign write_addr = {buf_write_ctx, buf_write_beat[RING_W-1:1]};

  if (GROUPS > 1) begin : g_write_groups
    assign write_group = write_addr[BANK_ADDR_W-1-:GROUP_W];
  end else begin : g_write_group
    assign write_group = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_even_s1 <= '0;
      write_odd_s1  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        write_even_s1[g] <= buf_write && write_group == GROUP_W'(g) && !buf_write_beat[0];
        write_odd_s1[g]  <= buf_write && write_group == GROUP_W'(g) && buf_write_beat[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buf_write) begin
      write_row_s1  <= write_addr[ROW_W-1:0];
      write_data_s1 <= buf_write_data;
    end
  end

  // Banks by beat parity, one RAM per macro group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    mbo_ram_1r1w #(
        .DEPTH(GROUP_DEPTH),
        .WIDTH(HDATA_W)
    ) u_even_bank (
        .clk  (clk),
        .re   (read_group_s1[g]),
        .raddr(even_row_s1[g]),
        .rdata(even_rdata_s2[g]),
        .we   (write_even_s1[g]),
        .waddr(write_row_s1),
        .wdata(write_data_s1)
    );

    mbo_ram_1r1w #(
        .DEPTH(GROUP_DEPTH),
        .WIDTH(HDATA_W)
    ) u_odd_bank (
        .clk  (clk),
        .re   (read_group_s1[g]),
        .raddr(odd_row_s1[g]),
        .rdata(odd_rdata_s2[g]),
        .we   (write_odd_s1[g]),
        .waddr(write_row_s1),
        .wdata(write_data_s1)
    );
  end

  // Pipeline valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= read_issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      meta_s1  <= meta_s0;
      group_s1 <= read_group;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      meta_s2  <= meta_s1;
      group_s2 <= group_s1;
    end
  end

  // Select the group that was read
  always_comb begin
    even_beat_s2 = '0;
    odd_beat_s2  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_s2 == GROUP_W'(g)) begin
        even_beat_s2 = even_beat_s2 | even_rdata_s2[g];
        odd_beat_s2  = odd_beat_s2 | odd_rdata_s2[g];
      end
    end
  end

  // Order the pair as older and newer beat
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      meta_s3 <= meta_s2;
      low_s3  <= meta_s2.swap ? odd_beat_s2 : even_beat_s2;
      high_s3 <= meta_s2.swap ? even_beat_s2 : odd_beat_s2;
    end
  end

  // Rotate by dwords and mask the lanes outside the chunk
  always_comb begin
    // Only the low half of the shifted pair is a beat.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*HDATA_W-1:0] pair;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [  HDATA_W-1:0] rotated;
    pair    = {high_s3, low_s3} >> (DWORD_BITS * int'(meta_s3.rotate));
    rotated = pair[HDATA_W-1:0];
    out_in  = '0;
    for (int lane = 0; lane < HSTRB_W; lane++) begin
      out_in.strb[lane] = LANE_W'(lane) >= meta_s3.first_lane && LANE_W'(lane) <= meta_s3.last_lane;
      out_in.data[8*lane+:8] = out_in.strb[lane] ? rotated[8*lane+:8] : 8'h00;
    end
    out_in.last = meta_s3.last;
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_w_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s3),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_beat),
      .count    (out_count)
  );

endmodule

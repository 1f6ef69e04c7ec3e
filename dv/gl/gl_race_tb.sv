// Same-edge race of the cell model flops

`timescale 1ps / 1ps

module gl_race_tb;

  localparam int PERIOD_PS = 1739;
  localparam int CYCLES = 200;
  localparam int CHAINS = 8;
  localparam int CASES = CHAINS + 4;
  localparam int MAX_BUFFERS = 4;

  // Clock buffers in front of the launch and the capture flop of each chain, chain 0 on the right
  localparam bit [4*CHAINS-1:0] LAUNCH_BUFFERS = 32'h0000_2200;
  localparam bit [4*CHAINS-1:0] CAPTURE_BUFFERS = 32'h0141_0200;
  localparam bit [CHAINS-1:0] CAPTURE_GATED = 8'b1000_0000;
  localparam bit [CHAINS-1:0] CAPTURE_PLACED_FIRST = 8'b0100_0010;

  // Pairs whose capture clock passes more cells than the launch clock, pair 0 on the right
  localparam bit [CASES-1:0] SKEWED = 12'b1010_1111_0000;

  reg clk = 1'b0;
  reg data = 1'b0;
  reg [1:0] history = 2'b00;
  reg primitives = 1'b0;

  wire [CASES-1:0] launch_qn;
  wire [CASES-1:0] capture_qn;
  wire [CASES-1:0] launch_expect;
  wire [CASES-1:0] capture_expect;
  wire [CASES-1:0] capture_early;

  integer differ[CASES];
  integer early[CASES];
  integer failures = 0;
  integer cycle = 0;
  integer raced = 0;
  reg bad;

  always #(PERIOD_PS / 2) clk = ~clk;

  // Build the gate chains
  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    wire [MAX_BUFFERS:0] launch_clock;
    wire [MAX_BUFFERS:0] capture_clock;
    wire capture_clock_used;

    assign launch_clock[0] = clk;
    assign capture_clock[0] = clk;

    for (genvar b = 0; b < LAUNCH_BUFFERS[4*c+:4]; b++) begin : g_launch_buffer
      BUFx2_ASAP7_75t_R buffer (
        .Y(launch_clock[b+1]),
        .A(launch_clock[b])
      );
    end

    for (genvar b = 0; b < CAPTURE_BUFFERS[4*c+:4]; b++) begin : g_capture_buffer
      BUFx2_ASAP7_75t_R buffer (
        .Y(capture_clock[b+1]),
        .A(capture_clock[b])
      );
    end

    if (CAPTURE_GATED[c]) begin : g_gated
      ICGx1_ASAP7_75t_R clock_gate (
        .GCLK(capture_clock_used),
        .ENA(1'b1),
        .SE(1'b0),
        .CLK(capture_clock[CAPTURE_BUFFERS[4*c+:4]])
      );
    end else begin : g_ungated
      assign capture_clock_used = capture_clock[CAPTURE_BUFFERS[4*c+:4]];
    end

    // Place the capture flop first in some chains, because the event order follows the source
    if (CAPTURE_PLACED_FIRST[c]) begin : g_capture_first
      DFFHQNx1_ASAP7_75t_R capture (
        .QN(capture_qn[c]),
        .D(launch_qn[c]),
        .CLK(capture_clock_used)
      );
      DFFHQNx1_ASAP7_75t_R launch (
        .QN(launch_qn[c]),
        .D(data),
        .CLK(launch_clock[LAUNCH_BUFFERS[4*c+:4]])
      );
    end else begin : g_launch_first
      DFFHQNx1_ASAP7_75t_R launch (
        .QN(launch_qn[c]),
        .D(data),
        .CLK(launch_clock[LAUNCH_BUFFERS[4*c+:4]])
      );
      DFFHQNx1_ASAP7_75t_R capture (
        .QN(capture_qn[c]),
        .D(launch_qn[c]),
        .CLK(capture_clock_used)
      );
    end

    assign launch_expect[c] = ~history[0];
    assign capture_expect[c] = history[1];
    assign capture_early[c] = history[0];
  end

  // Capture a gate flop in RTL, as a macro model does, on the same and on a buffered clock
  wire rtl_clock_buffered;
  reg rtl_capture_same;
  reg rtl_capture_buffered;

  BUFx2_ASAP7_75t_R rtl_clock_buffer (
    .Y(rtl_clock_buffered),
    .A(clk)
  );

  always @(posedge clk) rtl_capture_same <= launch_qn[CHAINS];

  DFFHQNx1_ASAP7_75t_R rtl_launch_same (
    .QN(launch_qn[CHAINS]),
    .D(data),
    .CLK(clk)
  );

  DFFHQNx1_ASAP7_75t_R rtl_launch_buffered (
    .QN(launch_qn[CHAINS+1]),
    .D(data),
    .CLK(clk)
  );

  always @(posedge rtl_clock_buffered) rtl_capture_buffered <= launch_qn[CHAINS+1];

  assign capture_qn[CHAINS] = ~rtl_capture_same;
  assign capture_qn[CHAINS+1] = ~rtl_capture_buffered;

  // Capture an RTL flop in a gate flop
  reg rtl_launch;

  always @(posedge clk) rtl_launch <= data;

  assign launch_qn[CHAINS+2] = ~rtl_launch;

  DFFHQNx1_ASAP7_75t_R gate_capture (
    .QN(capture_qn[CHAINS+2]),
    .D(launch_qn[CHAINS+2]),
    .CLK(clk)
  );

  // Chain two flops with set and reset, the capture clock through a buffer
  wire set_reset_clock;

  BUFx2_ASAP7_75t_R set_reset_buffer (
    .Y(set_reset_clock),
    .A(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R set_reset_launch (
    .QN(launch_qn[CHAINS+3]),
    .D(data),
    .RESETN(1'b1),
    .SETN(1'b1),
    .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R set_reset_capture (
    .QN(capture_qn[CHAINS+3]),
    .D(launch_qn[CHAINS+3]),
    .RESETN(1'b1),
    .SETN(1'b1),
    .CLK(set_reset_clock)
  );

  // Hold one flop in reset and one in set from time 0
  // The pins are driven by a variable that starts low, as a testbench reset is, because a constant
  // reaches the primitive in another order.
  reg held_low = 1'b0;
  wire held_reset_qn;
  wire held_set_qn;
  integer held_unknown = 0;

  DFFASRHQNx1_ASAP7_75t_R held_reset (
    .QN(held_reset_qn),
    .D(data),
    .RESETN(held_low),
    .SETN(1'b1),
    .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R held_set (
    .QN(held_set_qn),
    .D(data),
    .RESETN(1'b1),
    .SETN(held_low),
    .CLK(clk)
  );

  for (genvar c = CHAINS; c < CASES; c++) begin : g_expect
    assign launch_expect[c] = ~history[0];
    assign capture_expect[c] = history[1];
    assign capture_early[c] = history[0];
  end

  // Keep the last two sampled data values
  always @(posedge clk) history <= {history[0], data};

  initial begin
    primitives = $test$plusargs("PRIMITIVES");
    $display("gl_race: %0d flop pairs for %0d cycles, %0s", CASES, CYCLES,
             primitives ? "unchanged flop primitives" : "flop modules of the copy");
    for (int c = 0; c < CASES; c++) begin
      differ[c] = 0;
      early[c] = 0;
    end
    repeat (3) @(posedge clk);

    // Compare each pair on the falling edge, then change the data
    repeat (CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      for (int c = 0; c < CASES; c++) begin
        if (launch_qn[c] !== launch_expect[c] || capture_qn[c] !== capture_expect[c]) begin
          differ[c] = differ[c] + 1;
          if (launch_qn[c] === launch_expect[c] && capture_qn[c] === capture_early[c]) begin
            early[c] = early[c] + 1;
          end
        end
      end
      if (held_reset_qn !== 1'b1 || held_set_qn !== 1'b0) held_unknown = held_unknown + 1;
      data = $urandom;
    end

    // Judge each pair
    // With the unchanged primitives a skewed pair can sample a cycle early, depending on the event
    // order, and at least one must do so to show that the pairs can see the race at all.
    for (int c = 0; c < CASES; c++) begin
      bad = differ[c] != 0 && !(primitives && SKEWED[c] && early[c] == differ[c]);
      if (bad) failures = failures + 1;
      if (early[c] != 0) raced = raced + 1;
      $display("gl_race: pair %0d%0s, %0d of %0d cycles differ, %0d a cycle early%0s", c,
               SKEWED[c] ? " skewed" : "", differ[c], cycle, early[c], bad ? ", not allowed" : "");
    end

    $display("gl_race: flops held in set or reset from time 0 wrong in %0d of %0d cycles",
             held_unknown, cycle);
    if (held_unknown != 0) failures = failures + 1;

    if (failures != 0) begin
      $display("gl_race: FAIL, %0d pair or reset checks not met", failures);
    end else if (primitives && raced == 0) begin
      $display("gl_race: FAIL, no skewed pair sampled early, so the pairs cannot show the race");
    end else if (primitives) begin
      $display("gl_race: PASS, %0d of %0d skewed pairs sampled a cycle early and the others agree",
               raced, $countones(SKEWED));
    end else begin
      $display("gl_race: PASS, all %0d pairs agree", CASES);
    end
    $finish;
  end

endmodule

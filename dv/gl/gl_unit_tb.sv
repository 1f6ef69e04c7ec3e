// Gate-level unit check of the error merge

`timescale 1ps / 1ps

module gl_unit_tb;

  localparam int PERIOD_PS = 1739;
  localparam int SOURCES = 11;
  localparam int RECORD_W = 65;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [SOURCES-1:0] src_valid = '0;
  reg [SOURCES-1:0] src_drop = '0;
  reg out_ready = 1'b0;

  // Records in netlist order, source 0 in the top bits
  reg [SOURCES*RECORD_W-1:0] records = '0;

  wire [SOURCES-1:0] gate_ready;
  wire gate_valid;
  wire [RECORD_W-1:0] gate_record;
  wire [SOURCES-1:0] gate_taken;
  wire [RECORD_W-1:0] gate_taken_record;
  wire [15:0] gate_overflow;

  reg [SOURCES-1:0] expect_ready;
  reg expect_valid;
  reg [RECORD_W-1:0] expect_record;
  reg [SOURCES-1:0] expect_taken;
  reg [RECORD_W-1:0] expect_taken_record;
  reg [15:0] expect_overflow;

  integer cycles = 0;
  integer cycle = 0;
  integer mismatches = 0;
  integer records_out = 0;
  integer trace;
  integer fields;
  reg [8*256-1:0] trace_name;

  always #(PERIOD_PS / 2) clk = ~clk;

  mbo_err_merge_gl gate (
    .clk(clk),
    .rst_n(rst_n),
    .src_valid(src_valid),
    .src_ready(gate_ready),
    .src_record(records),
    .src_drop(src_drop),
    .out_valid(gate_valid),
    .out_ready(out_ready),
    .out_record(gate_record),
    .taken_valid(gate_taken),
    .taken_record(gate_taken_record),
    .overflow_count(gate_overflow)
  );

`ifdef GL_UNIT_RTL
  // Run the RTL beside the netlist and write its trace for the Icarus replay
  logic [RECORD_W-1:0] rtl_records[SOURCES];
  wire [SOURCES-1:0] rtl_ready;
  wire rtl_valid;
  wire [RECORD_W-1:0] rtl_record;
  wire [SOURCES-1:0] rtl_taken;
  wire [RECORD_W-1:0] rtl_taken_record;
  wire [15:0] rtl_overflow;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      rtl_records[s] = records[(SOURCES-1-s)*RECORD_W+:RECORD_W];
    end
  end

  mbo_err_merge #(
    .N_SRC(SOURCES),
    .REC_W(RECORD_W),
    .DEPTH(32),
    .TAG_BIT(0),
    .NO_DROP_MASK(11'd1024)
  ) rtl (
    .clk(clk),
    .rst_n(rst_n),
    .src_valid(src_valid),
    .src_ready(rtl_ready),
    .src_record(rtl_records),
    .src_drop(src_drop),
    .out_valid(rtl_valid),
    .out_ready(out_ready),
    .out_record(rtl_record),
    .taken_valid(rtl_taken),
    .taken_record(rtl_taken_record),
    .overflow_count(rtl_overflow)
  );

  // Draw the next inputs
  task automatic next_inputs;
    begin
      src_valid = SOURCES'($urandom);
      src_drop = ($urandom_range(7) == 0) ? SOURCES'($urandom) : '0;
      for (int s = 0; s < SOURCES; s++) begin
        records[s*RECORD_W+:RECORD_W] = {$urandom, $urandom, $urandom};
      end
      out_ready = $urandom_range(3) != 0;
      $fdisplay(trace, "%h %h %h %b", src_valid, src_drop, records, out_ready);
    end
  endtask
`endif

  // Compare the netlist outputs with the expected ones
  task automatic compare;
    begin
      if (gate_ready !== expect_ready || gate_valid !== expect_valid ||
          gate_overflow !== expect_overflow || (expect_valid && gate_record !== expect_record) ||
          gate_taken !== expect_taken || gate_taken_record !== expect_taken_record) begin
        mismatches = mismatches + 1;
        if (mismatches <= 5) begin
          $display("gl_unit: cycle %0d, valid %b ready %h overflow %0d record %h taken %h %h, expected %b %h %0d %h %h %h",
                   cycle, gate_valid, gate_ready, gate_overflow, gate_record, gate_taken,
                   gate_taken_record, expect_valid, expect_ready, expect_overflow, expect_record,
                   expect_taken, expect_taken_record);
        end
      end
      if (expect_valid && out_ready) records_out = records_out + 1;
    end
  endtask

  initial begin
    if (!$value$plusargs("TRACE=%s", trace_name)) trace_name = "gl_unit_trace.txt";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
`ifdef GL_UNIT_RTL
    trace = $fopen(trace_name, "w");
    $display("gl_unit: netlist against RTL for %0d cycles, trace %0s", cycles, trace_name);
`else
    trace = $fopen(trace_name, "r");
    $display("gl_unit: netlist against the trace %0s", trace_name);
`endif
    if (trace == 0) begin
      $display("gl_unit: FAIL, cannot open %0s", trace_name);
      $finish;
    end
    repeat (5) @(posedge clk);
    #(PERIOD_PS / 4) rst_n = 1'b1;

`ifdef GL_UNIT_RTL
    // Check each cycle against the RTL
    $fdisplay(trace, "%0d", cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle = cycle + 1;
      expect_ready = rtl_ready;
      expect_valid = rtl_valid;
      expect_record = rtl_record;
      expect_overflow = rtl_overflow;
      expect_taken = rtl_taken;
      expect_taken_record = rtl_taken_record;
      $fdisplay(trace, "%h %b %h %h %h %h", expect_ready, expect_valid, expect_record,
                expect_overflow, expect_taken, expect_taken_record);
      compare();
      next_inputs();
    end
`else
    // Replay the trace
    fields = $fscanf(trace, "%d\n", cycles);
    if (fields != 1) cycles = 0;
    repeat (cycles) begin
      @(negedge clk);
      cycle = cycle + 1;
      fields = $fscanf(trace, "%h %b %h %h %h %h\n", expect_ready, expect_valid, expect_record,
                       expect_overflow, expect_taken, expect_taken_record);
      if (fields != 6) begin
        $display("gl_unit: FAIL, trace ends early");
        $finish;
      end
      compare();
      fields = $fscanf(trace, "%h %h %h %b\n", src_valid, src_drop, records, out_ready);
    end
`endif
    $fclose(trace);

    if (cycles == 0 || records_out == 0) begin
      $display("gl_unit: FAIL, %0d cycles and %0d records out", cycles, records_out);
    end else if (mismatches != 0) begin
      $display("gl_unit: FAIL, %0d of %0d cycles differ, %0d records out", mismatches, cycles,
               records_out);
    end else begin
      $display("gl_unit: PASS, %0d cycles equal, %0d records out, %0d overflow", cycles,
               records_out, gate_overflow);
    end
    $finish;
  end

endmodule

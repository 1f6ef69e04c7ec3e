// Error merge test case

module tb_mbo_err_merge_case #(
    parameter int                N_SRC        = 4,
    parameter int                REC_W        = 66,
    parameter int                DEPTH        = 32,
    parameter int                TAG_BIT      = 0,
    parameter logic  [N_SRC-1:0] NO_DROP_MASK = '0,
    parameter string             NAME         = "merge"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int SOURCE_BITS = 8;
  localparam int SEQUENCE_BITS = 20;
  localparam int IDENTITY_BITS = SOURCE_BITS + SEQUENCE_BITS;
  localparam int PAYLOAD_BITS = REC_W - 1;
  localparam int PHASE_CYCLES = 1000;
  localparam logic [15:0] SATURATED = 16'hffff;

  typedef struct {
    logic [REC_W-1:0] record;
    bit               has_tag;
    int               arrival;
    bit               delivered;
    bit               dropped;
    int               delivery;
  } entry_t;

  logic   [N_SRC-1:0] src_valid;
  logic   [N_SRC-1:0] src_ready;
  logic   [REC_W-1:0] src_record        [N_SRC];
  logic   [N_SRC-1:0] src_drop;
  logic               out_valid;
  logic               out_ready;
  logic   [REC_W-1:0] out_record;
  logic   [N_SRC-1:0] taken_valid;
  logic   [REC_W-1:0] taken_record;
  logic   [     15:0] overflow_count;

  entry_t             log               [int];
  int                 next_sequence     [N_SRC];
  int                 resolved          [N_SRC];
  int                 valid_percent     [N_SRC];
  int                 tag_percent;
  int                 drop_percent;
  int                 source_drops;
  int                 out_percent;
  int                 cycle;
  logic   [     15:0] overflow_log      [    $];
  int                 drops_at          [int];
  int                 last_source;
  bit                 check_rotation;
  int                 rotation_checks;
  int                 tagged_delivered;
  int                 tagless_delivered;
  int                 drops;
  int                 overflow_mark;
  int                 taken_source;
  logic   [REC_W-1:0] taken_expected;
  int                 taken_checks;

  mbo_err_merge #(
      .N_SRC       (N_SRC),
      .REC_W       (REC_W),
      .DEPTH       (DEPTH),
      .TAG_BIT     (TAG_BIT),
      .NO_DROP_MASK(NO_DROP_MASK)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .src_valid     (src_valid),
      .src_ready     (src_ready),
      .src_record    (src_record),
      .src_drop      (src_drop),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_record    (out_record),
      .taken_valid   (taken_valid),
      .taken_record  (taken_record),
      .overflow_count(overflow_count)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_err_merge: %s: %s", NAME, reason);
    $fatal(1, "%s: %s", NAME, reason);
  endtask

  function automatic int key(input int source, input int sequence_number);
    return source * (1 << SEQUENCE_BITS) + sequence_number;
  endfunction

  // Build a record with the tag at TAG_BIT and identity in the payload
  function automatic logic [REC_W-1:0] make_record(input logic [SOURCE_BITS-1:0] source,
                                                   input logic [SEQUENCE_BITS-1:0] sequence_number,
                                                   input bit has_tag);
    logic [PAYLOAD_BITS-1:0] payload;
    logic [       REC_W-1:0] spread;
    logic [       REC_W-1:0] low_mask;
    for (int i = 0; i < PAYLOAD_BITS; i += 32) begin
      payload = (payload << 32) | PAYLOAD_BITS'($urandom);
    end
    payload[SOURCE_BITS-1:0] = source;
    payload[SOURCE_BITS+:SEQUENCE_BITS] = sequence_number;
    spread = REC_W'(payload);
    low_mask = (REC_W'(1) << TAG_BIT) - 1'b1;
    return ((spread & ~low_mask) << 1) | (REC_W'(has_tag) << TAG_BIT) | (spread & low_mask);
  endfunction

  function automatic logic [PAYLOAD_BITS-1:0] payload_of(input logic [REC_W-1:0] record);
    logic [REC_W-1:0] low_mask;
    low_mask = (REC_W'(1) << TAG_BIT) - 1'b1;
    return PAYLOAD_BITS'(((record >> 1) & ~low_mask) | (record & low_mask));
  endfunction

  // Sample both handshakes and drive the next cycle
  task automatic step();
    logic [IDENTITY_BITS-1:0] identity;
    int                       source;
    int                       sequence_number;
    bit                       has_tag;

    @(posedge clk);
    overflow_log.push_back(overflow_count);

    // Check the taken pulse of the last output record
    if (taken_source < 0 && taken_valid != '0) begin
      fail($sformatf("taken pulse %b without an output record at cycle %0d", taken_valid, cycle));
    end
    if (taken_source >= 0) begin
      if (taken_valid != N_SRC'(1) << taken_source || taken_record != taken_expected) begin
        fail($sformatf("taken pulse %b record %h at cycle %0d, expected source %0d record %h",
                       taken_valid, taken_record, cycle, taken_source, taken_expected));
      end
      taken_checks++;
    end
    taken_source = -1;

    // Count losses reported by the sources
    for (int s = 0; s < N_SRC; s++) begin
      if (src_drop[s]) begin
        source_drops++;
        if (drops_at.exists(cycle)) drops_at[cycle]++;
        else drops_at[cycle] = 1;
      end
    end

    // Accept source records into the log
    for (int s = 0; s < N_SRC; s++) begin
      if (src_valid[s] && !src_record[s][TAG_BIT] && !NO_DROP_MASK[s] && !src_ready[s]) begin
        fail($sformatf("source %0d stalled a tagless record at cycle %0d", s, cycle));
      end
      if (src_valid[s] && src_ready[s]) begin
        log[key(
            s, next_sequence[s]
        )] =
        '{
            record: src_record[s],
            has_tag: src_record[s][TAG_BIT],
            arrival: cycle,
            delivered: 1'b0,
            dropped: 1'b0,
            delivery: 0
        };
        next_sequence[s]++;
      end
    end

    // Match the output against the log
    if (out_valid && out_ready) begin
      identity        = IDENTITY_BITS'(payload_of(out_record));
      source          = int'(identity[SOURCE_BITS-1:0]);
      sequence_number = int'(identity[SOURCE_BITS+:SEQUENCE_BITS]);
      has_tag         = out_record[TAG_BIT];
      if (source >= N_SRC || !log.exists(key(source, sequence_number))) begin
        fail($sformatf("unknown record %h at cycle %0d", out_record, cycle));
      end
      if (log[key(source, sequence_number)].record != out_record) begin
        fail($sformatf(
             "record %h corrupted, sent %h", out_record, log[key(source, sequence_number)].record));
      end
      if (sequence_number < resolved[source]) begin
        fail($sformatf("source %0d record %0d out of order or repeated", source, sequence_number));
      end
      for (int skipped = resolved[source]; skipped < sequence_number; skipped++) begin
        if (log[key(source, skipped)].has_tag || NO_DROP_MASK[source]) begin
          fail($sformatf("source %0d waiting record %0d was dropped", source, skipped));
        end
        log[key(source, skipped)].dropped = 1'b1;
      end
      taken_source                                = source;
      taken_expected                              = out_record;
      log[key(source, sequence_number)].delivered = 1'b1;
      log[key(source, sequence_number)].delivery  = cycle;
      resolved[source]                            = sequence_number + 1;
      if (has_tag) tagged_delivered++;
      else tagless_delivered++;
      if (check_rotation && N_SRC > 1) begin
        if (last_source >= 0 && source != (last_source + 1) % N_SRC) begin
          fail($sformatf("source %0d followed source %0d while all requested", source, last_source
               ));
        end
        rotation_checks++;
      end
      last_source = source;
    end

    cycle++;
    if (cycle % 5000 == 0) begin
      $display("%s: cycle %0d, %0d tagged and %0d tagless delivered, overflow_count %0d", NAME,
               cycle, tagged_delivered, tagless_delivered, overflow_count);
    end

    // Hold a stalled tagged record, otherwise offer a new one
    for (int s = 0; s < N_SRC; s++) begin
      if (!(src_valid[s] && !src_ready[s])) begin
        src_valid[s] <= $urandom_range(0, 99) < valid_percent[s];
        src_record[s] <= make_record(
            SOURCE_BITS'(s), SEQUENCE_BITS'(next_sequence[s]), $urandom_range(0, 99) < tag_percent
        );
      end
    end
    for (int s = 0; s < N_SRC; s++) begin
      src_drop[s] <= $urandom_range(0, 99) < drop_percent;
    end
    out_ready <= $urandom_range(0, 99) < out_percent;
  endtask

  task automatic set_sources(input int percent);
    for (int s = 0; s < N_SRC; s++) valid_percent[s] = percent;
  endtask

  // Let queued records drain with the sources idle
  task automatic drain();
    set_sources(0);
    out_percent    = 100;
    drop_percent   = 0;
    check_rotation = 1'b0;
    while (src_valid != '0 || out_valid) step();
    repeat (10) step();
  endtask

  task automatic random_phase();
    for (int s = 0; s < N_SRC; s++) valid_percent[s] = $urandom_range(0, 4) * 25;
    tag_percent  = $urandom_range(0, 4) * 25;
    out_percent  = $urandom_range(0, 4) * 25;
    drop_percent = $urandom_range(0, 2) * 5;
    repeat (PHASE_CYCLES) step();
  endtask

  // Expect no loss from one tagless source with a free output
  task automatic single_source_phase();
    drain();
    valid_percent[0] = 100;
    tag_percent      = 0;
    overflow_mark    = int'(overflow_count);
    repeat (PHASE_CYCLES) step();
    if (int'(overflow_count) != overflow_mark) fail("single tagless source lost records");
  endtask

  // Expect tagged traffic from every source served in turn
  task automatic rotation_phase();
    drain();
    set_sources(100);
    tag_percent    = 100;
    last_source    = -1;
    check_rotation = 1'b1;
    repeat (PHASE_CYCLES) step();
    check_rotation = 1'b0;
  endtask

  // Flood a blocked output with tagless records until the counter saturates
  task automatic saturation_phase();
    drain();
    set_sources(100);
    tag_percent = 0;
    out_percent = 0;
    while (overflow_count != SATURATED) step();
    $display("%s: overflow_count saturated at cycle %0d", NAME, cycle);
    repeat (PHASE_CYCLES) step();
    if (overflow_count != SATURATED) fail("overflow_count left saturation");
  endtask

  // Check every record's fate and the counter history
  task automatic final_accounting();
    longint total;
    int     latest_delivery;
    int     previous_delivery;
    for (int s = 0; s < N_SRC; s++) begin
      latest_delivery   = -1;
      previous_delivery = -1;
      for (int n = 0; n < next_sequence[s]; n++) begin
        if (n >= resolved[s]) begin
          if (log[key(s, n)].has_tag || NO_DROP_MASK[s]) begin
            fail($sformatf("source %0d waiting record %0d lost", s, n));
          end
          log[key(s, n)].dropped = 1'b1;
        end
        if (log[key(s, n)].dropped) begin
          drops++;
          if (drops_at.exists(log[key(s, n)].arrival)) drops_at[log[key(s, n)].arrival]++;
          else drops_at[log[key(s, n)].arrival] = 1;

          // A drop needs two older records of the source still waiting. Deliveries follow
          // source order, so the two latest older deliveries decide it.
          if (previous_delivery <= log[key(s, n)].arrival) begin
            fail($sformatf("source %0d record %0d dropped with a free holding entry", s, n));
          end
        end else begin
          previous_delivery = latest_delivery;
          latest_delivery   = log[key(s, n)].delivery;
        end
      end
    end

    total = 0;
    for (int c = 0; c + 1 < overflow_log.size(); c++) begin
      if (drops_at.exists(c)) total += longint'(drops_at[c]);
      if (overflow_log[c+1] != ((total > 65535) ? SATURATED : 16'(total))) begin
        fail($sformatf(
             "overflow_count %0d at cycle %0d, expected %0d", overflow_log[c+1], c + 1, total));
      end
    end
  endtask

  initial begin
    src_valid    = '0;
    src_drop     = '0;
    drop_percent = 0;
    out_ready    = 1'b0;
    done         = 1'b0;
    last_source  = -1;
    taken_source = -1;
    for (int s = 0; s < N_SRC; s++) src_record[s] = '0;
    set_sources(0);
    wait (rst_n);

    random_phase();
    single_source_phase();
    random_phase();
    rotation_phase();
    for (int p = 0; p < 6; p++) random_phase();
    single_source_phase();
    rotation_phase();
    saturation_phase();
    for (int p = 0; p < 4; p++) random_phase();
    drain();
    final_accounting();

    if (rotation_checks < PHASE_CYCLES)
      fail($sformatf("only %0d rotation checks", rotation_checks));
    if (tagged_delivered < 1000) fail($sformatf("only %0d tagged records", tagged_delivered));
    if (source_drops == 0) fail("no source-reported drops were exercised");
    if (taken_checks != tagged_delivered + tagless_delivered) begin
      fail($sformatf("%0d taken pulses checked for %0d records out", taken_checks,
                     tagged_delivered + tagless_delivered));
    end
    $display("%s: done, %0d tagged and %0d tagless delivered, %0d dropped, %0d reported by sources, %0d taken pulses checked",
             NAME, tagged_delivered, tagless_delivered, drops, source_drops, taken_checks);
    done = 1'b1;
  end

endmodule

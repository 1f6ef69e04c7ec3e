// Round-robin arbiter test case

module tb_mbo_rr_arb_case #(
    parameter int    N      = 4,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "arb"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  logic [          N-1:0] req;
  logic                   advance;
  logic [          N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;
  logic                   grant_valid;
  logic [          N-1:0] core_grant;
  logic [INDEX_WIDTH-1:0] core_grant_index;
  logic                   core_grant_valid;
  logic                   grant_above;
  logic [INDEX_WIDTH-1:0] first_index;

  int                     pointer;
  int                     mask_start;
  int                     expected_index;
  int                     expected_first;
  int                     cycle;
  int                     grants;
  int                     wraps;
  int                     above;
  int                     lowest;
  int                     density;
  int                     grant_count    [N];

  mbo_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // The core with the ring outputs, on the same requests
  mbo_rr_arb_core #(
      .N(N)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (core_grant),
      .grant_index(core_grant_index),
      .grant_valid(core_grant_valid),
      .grant_above(grant_above),
      .first_index(first_index)
  );

  task automatic fail(input string reason);
    $display("FAIL tb_mbo_rr_arb: %s: %s", NAME, reason);
    $fatal(1, "%s: %s", NAME, reason);
  endtask

  // Draw requests with a phase-dependent density
  function automatic logic [N-1:0] random_req();
    logic [N-1:0] bits;
    for (int i = 0; i < N; i++) begin
      bits[i] = $urandom_range(0, 99) < density;
    end
    return bits;
  endfunction

  // Search from the pointer, wrapping once
  function automatic int model_grant(input logic [N-1:0] bits);
    for (int step = 0; step < N; step++) begin
      if (bits[(pointer+step)%N]) return (pointer + step) % N;
    end
    return -1;
  endfunction

  // Find the lowest request
  function automatic int model_first(input logic [N-1:0] bits);
    for (int i = 0; i < N; i++) begin
      if (bits[i]) return i;
    end
    return -1;
  endfunction

  initial begin
    req        = '0;
    advance    = 1'b0;
    done       = 1'b0;
    pointer    = 0;
    mask_start = 0;
    density    = 50;
    wait (rst_n);

    while (cycle < CYCLES) begin
      // Drive a request set away from the edge
      @(negedge clk);
      req     = random_req();
      advance = $urandom_range(0, 3) != 0;
      #1;

      // Compare the combinational outputs with the model
      expected_index = model_grant(req);
      if (grant_valid != (expected_index >= 0)) begin
        fail($sformatf("grant_valid %0b for req %h at cycle %0d", grant_valid, req, cycle));
      end
      if (expected_index < 0) begin
        if (grant != '0) fail($sformatf("grant %h without requests at cycle %0d", grant, cycle));
      end else begin
        if (grant != (N'(1) << expected_index)) begin
          fail($sformatf(
               "grant %h for req %h, pointer %0d, expected index %0d at cycle %0d",
               grant,
               req,
               pointer,
               expected_index,
               cycle
               ));
        end
        if (int'(grant_index) != expected_index) begin
          fail($sformatf(
               "grant_index %0d, expected %0d at cycle %0d", grant_index, expected_index, cycle));
        end
      end

      // Compare the core, whose grant must match and whose ring outputs follow the model
      expected_first = model_first(req);
      if (core_grant != grant || core_grant_index != grant_index
          || core_grant_valid != grant_valid) begin
        fail($sformatf("core grant %h differs from grant %h at cycle %0d", core_grant, grant,
                       cycle));
      end
      if (grant_above != ((req >> mask_start) != '0)) begin
        fail($sformatf("grant_above %0b for req %h, pointer %0d at cycle %0d", grant_above, req,
                       pointer, cycle));
      end
      if (expected_first >= 0 && int'(first_index) != expected_first) begin
        fail($sformatf("first_index %0d, expected %0d at cycle %0d", first_index, expected_first,
                       cycle));
      end
      if (grant_above) above++;
      else if (expected_index >= 0) lowest++;

      // Move the pointer on the coming edge
      if (advance && expected_index >= 0) begin
        if (expected_index < pointer) wraps++;
        pointer = (expected_index + 1) % N;
        mask_start = expected_index + 1;
        grants++;
        grant_count[expected_index]++;
      end

      cycle++;
      if (cycle % 1000 == 0) density = $urandom_range(0, 4) * 25;
      if (cycle % 5000 == 0) $display("%s: cycle %0d, %0d grants", NAME, cycle, grants);
    end

    for (int i = 0; i < N; i++) begin
      if (grant_count[i] == 0) fail($sformatf("index %0d never granted", i));
    end
    if (N > 1 && wraps < 10) fail($sformatf("pointer wrapped only %0d times", wraps));
    if (above == 0 || (N > 1 && lowest == 0)) begin
      fail($sformatf("%0d picks at or past the pointer and %0d from the lowest", above, lowest));
    end
    $display("%s: done, %0d grants, %0d wraps, %0d picks at or past the pointer, %0d lowest",
             NAME, grants, wraps, above, lowest);
    done = 1'b1;
  end

endmodule

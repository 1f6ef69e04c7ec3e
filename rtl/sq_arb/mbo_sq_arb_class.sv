// Class arbitration of the submission arbiter

module mbo_sq_arb_class
  import mbo_pkg::*;
#(
    localparam int CLASSES      = 4,
    localparam int WEIGHTED     = 3,
    localparam int WEIGHT_W     = 8,
    localparam int WRR_CREDIT_W = WEIGHT_W + 1,
    localparam int ADMIN_FREE_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Function state and settings
    input logic        fn_resetting,
    input logic        cfg_write,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 7:3 of the FWC_SET_ARB data are reserved.
    input logic [31:0] cfg_data,
    // verilator lint_on UNUSEDSIGNAL

    // Waiting SQs of the function
    input logic [CLASSES-1:0] class_any,

    // Pools and the function room
    input logic [       TAG_W-1:0] io_unpromised,
    input logic [ADMIN_FREE_W-1:0] admin_unpromised,
    input logic [     CLAIM_W-1:0] fn_room,

    // Weighted grants and their refunds
    input logic               granted,
    input logic [        1:0] grant_class,
    input logic [CLAIM_W-1:0] grant_limit,
    input logic               refunded,
    input logic [        1:0] refund_class,
    input logic [CLAIM_W-1:0] refund_entries,

    // Class choice and claim sizes
    output logic                                  select_valid,
    output logic [         1:0]                   select_class,
    output logic [ CLAIM_W-1:0]                   io_limit,
    output logic [ CLAIM_W-1:0]                   admin_limit,
    output logic [WEIGHTED-1:0][WRR_CREDIT_W-1:0] class_credit
);

  localparam int AB_W = 3;
  localparam int NOTE_COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam logic [AB_W-1:0] AB_RESET = AB_W'($clog2(FETCH_MAX_ENTRIES));
  localparam logic [CLAIM_W-1:0] CLAIM_MAX = CLAIM_W'(FETCH_MAX_ENTRIES);

  // Arbitration settings of a function
  typedef struct packed {
    logic [WEIGHT_W-1:0] high_weight;
    logic [WEIGHT_W-1:0] medium_weight;
    logic [WEIGHT_W-1:0] low_weight;
    logic [AB_W-1:0]     burst;
  } arb_cfg_t;

  localparam arb_cfg_t ARB_CFG_RESET = '{
      high_weight: '0,
      medium_weight: '0,
      low_weight: '0,
      burst: AB_RESET
  };

  arb_cfg_t                                      arb_cfg;
  // verilator lint_off UNUSEDSIGNAL
  // The weights in force are held as class credit, so only AB is read from the active copy.
  arb_cfg_t                                      arb_active;
  // verilator lint_on UNUSEDSIGNAL
  logic     [NOTE_COUNT_W-1:0]                   weighted_pending;
  logic     [    WEIGHTED-1:0]                   has_credit;
  logic     [WRR_CREDIT_W-1:0]                   credit;
  logic     [     CLAIM_W-1:0]                   limit;
  logic                                          round_end;
  logic     [    WEIGHTED-1:0][WRR_CREDIT_W-1:0] credit_spent;
  logic     [    WEIGHTED-1:0][WRR_CREDIT_W-1:0] credit_idle;

  function automatic logic [CLAIM_W-1:0] smaller(input logic [CLAIM_W-1:0] a,
                                                 input logic [CLAIM_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [CLAIM_W-1:0] cap(input logic [TAG_W-1:0] value);
    return (value >= TAG_W'(FETCH_MAX_ENTRIES)) ? CLAIM_MAX : CLAIM_W'(value);
  endfunction

  function automatic logic [CLAIM_W-1:0] burst_entries(input logic [AB_W-1:0] burst);
    return (burst >= AB_RESET) ? CLAIM_MAX : CLAIM_W'(1 << burst);
  endfunction

  function automatic logic [WRR_CREDIT_W-1:0] class_weight(
      input logic [WEIGHT_W-1:0] high_weight, input logic [WEIGHT_W-1:0] medium_weight,
      input logic [WEIGHT_W-1:0] low_weight, input int slot);
    logic [WEIGHT_W-1:0] weight;
    unique case (slot)
      0:       weight = high_weight;
      1:       weight = medium_weight;
      default: weight = low_weight;
    endcase
    return WRR_CREDIT_W'(weight) + 1'b1;
  endfunction

  // Choose the class
  // Urgent is strict. The weighted classes take turns by priority while they hold credit. A
  // round ends once no class with a waiting SQ has credit and no weighted claim of the function
  // is in flight, because a short claim gives credit back.
  for (genvar w = 0; w < WEIGHTED; w++) begin : g_credit
    assign has_credit[w] = class_any[w+1] && class_credit[w] != '0;
  end

  always_comb begin
    select_valid = 1'b1;
    select_class = CLASS_URGENT;
    credit       = '0;
    if (class_any[CLASS_URGENT]) begin
      select_class = CLASS_URGENT;
    end else if (has_credit[0]) begin
      select_class = CLASS_HIGH;
      credit       = class_credit[0];
    end else if (has_credit[1]) begin
      select_class = CLASS_MEDIUM;
      credit       = class_credit[1];
    end else if (has_credit[2]) begin
      select_class = CLASS_LOW;
      credit       = class_credit[2];
    end else begin
      select_valid = 1'b0;
    end
  end

  assign round_end = !(|has_credit) && weighted_pending == '0;

  // Size the claims
  // The pool count arrives late from the parser, so it is taken last, through one compare.
  always_comb begin
    limit = smaller(burst_entries(arb_active.burst), fn_room);
    if (select_class != CLASS_URGENT) begin
      limit = smaller(limit, cap(TAG_W'(credit)));
    end
    io_limit = smaller(limit, cap(io_unpromised));
    admin_limit = smaller(burst_entries(arb_active.burst), cap(TAG_W'(admin_unpromised)));
  end

  // Keep the settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_cfg <= ARB_CFG_RESET;
    end else if (fn_resetting) begin
      arb_cfg <= ARB_CFG_RESET;
    end else if (cfg_write) begin
      arb_cfg <= '{
          high_weight: cfg_data[31:24],
          medium_weight: cfg_data[23:16],
          low_weight: cfg_data[15:8],
          burst: cfg_data[AB_W-1:0]
      };
    end
  end

  // Spend, refund and reload the class credit
  // New settings are taken only when a round ends, never in the middle of one. The grant
  // arrives late in the cycle, so it only selects between the two results. A refund never meets
  // the end of a round, because a weighted claim in flight holds the round open.
  always_comb begin
    for (int w = 0; w < WEIGHTED; w++) begin
      logic [WRR_CREDIT_W-1:0] refund;
      refund = (refunded && refund_class == 2'(w + 1)) ? WRR_CREDIT_W'(refund_entries) : '0;
      credit_spent[w] = class_credit[w] + refund
          - ((grant_class == 2'(w + 1)) ? WRR_CREDIT_W'(grant_limit) : '0);
      credit_idle[w] = round_end ? class_weight(arb_cfg.high_weight, arb_cfg.medium_weight,
                                                arb_cfg.low_weight, w) : class_credit[w] + refund;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_active <= ARB_CFG_RESET;
    end else if (fn_resetting) begin
      arb_active <= ARB_CFG_RESET;
    end else if (round_end && !granted) begin
      arb_active <= arb_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WEIGHTED; w++) begin
        class_credit[w] <= WRR_CREDIT_W'(1);
      end
    end else if (fn_resetting) begin
      for (int w = 0; w < WEIGHTED; w++) begin
        class_credit[w] <= WRR_CREDIT_W'(1);
      end
    end else if (granted || refunded || round_end) begin
      class_credit <= granted ? credit_spent : credit_idle;
    end
  end

  // Count weighted claims in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weighted_pending <= '0;
    end else if (granted != refunded) begin
      weighted_pending <= granted ? weighted_pending + 1'b1 : weighted_pending - 1'b1;
    end
  end

endmodule

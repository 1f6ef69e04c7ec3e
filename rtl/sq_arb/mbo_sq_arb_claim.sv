// Claim accounting of the submission arbiter

module mbo_sq_arb_claim
  import mbo_pkg::*;
#(
    parameter  int NUM_FUNCS       = PF_FUNCS,
    parameter  int IOQ_PER_FUNC    = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_QUEUES      = NUM_FUNCS * QUEUES_PER_FUNC,
    localparam int CREDIT_W        = $clog2(FETCH_SLOTS + 1),
    localparam int NOTE_COUNT_W    = $clog2(FETCH_SLOTS + 1),
    localparam int ADMIN_FREE_W    = 7
) (
    input logic clk,
    input logic rst_n,

    // Grant
    input logic                               grant,
    input logic [NUM_QUEUES-1:0]              grant_queues,
    input logic [ NUM_FUNCS-1:0]              offer_admin_fn,
    input logic [ NUM_FUNCS-1:0]              offer_io_fn,
    input logic [ NUM_FUNCS-1:0][CLAIM_W-1:0] admin_limit,
    input logic [ NUM_FUNCS-1:0][CLAIM_W-1:0] io_limit,
    input logic                               grant_admin,
    input logic                               grant_weighted,
    input logic [      FN_W-1:0]              grant_fn,
    input logic [           1:0]              grant_class,

    // Claim results and fetch slots
    input  logic                          qctx_arb_claim_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The queue, limit and count fields are read here, the rest of the payload is not.
    input  mbo_claim_done_t               qctx_arb_claim_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [        1:0] fetch_arb_slot_free,
    output logic                          done_admin,
    output logic                          done_weighted,
    output logic            [   FN_W-1:0] done_fn,
    output logic            [        1:0] done_class,
    output logic            [CLAIM_W-1:0] done_unused,

    // Tag pools
    input logic                                 parse_arb_entry_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the admin and function fields are read here.
    input mbo_entry_done_t                      parse_arb_entry_done,
    // verilator lint_on UNUSEDSIGNAL
    input logic            [    TAG_W-1:0]      parse_all_io_free,
    // verilator lint_off UNUSEDSIGNAL
    // Entries past NUM_FUNCS are unused.
    input logic            [MAX_FUNCS-1:0][6:0] parse_all_admin_free,
    // verilator lint_on UNUSEDSIGNAL

    // Queues, slots and pools
    output logic [  NUM_QUEUES-1:0]                   in_flight,
    output logic [    CREDIT_W-1:0]                   io_slot_credit,
    output logic [    CREDIT_W-1:0]                   admin_slot_credit,
    output logic [       TAG_W-1:0]                   io_promised_now,
    output logic [       TAG_W-1:0]                   io_unpromised,
    output logic [   NUM_FUNCS-1:0][ADMIN_FREE_W-1:0] admin_promised_now,
    output logic [   NUM_FUNCS-1:0][ADMIN_FREE_W-1:0] admin_unpromised,
    output logic                                      note_ready,
    output logic                                      note_valid,
    output logic [NOTE_COUNT_W-1:0]                   note_count
);

  // Grant remembered until its claim is done
  typedef struct packed {
    logic            admin;
    logic            weighted;
    logic [FN_W-1:0] fn;
    logic [1:0]      class_id;
  } grant_note_t;

  logic        [    TAG_W-1:0]                   io_promised;
  logic                                          io_entry_done;
  logic        [    TAG_W-1:0]                   io_free_kept;
  logic        [    TAG_W-1:0]                   io_free_done;
  logic        [NUM_FUNCS-1:0][ADMIN_FREE_W-1:0] admin_promised;
  grant_note_t                                   grant_note;
  logic        [  CLAIM_W-1:0]                   io_claim;
  logic        [    TAG_W-1:0]                   io_promised_kept;
  logic        [    TAG_W-1:0]                   io_promised_claimed;
  grant_note_t                                   done_note;

  // Decode the admin pools
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    assign admin_promised_now[f] = admin_promised[f] - ADMIN_FREE_W'(parse_arb_entry_done_valid
        && parse_arb_entry_done.admin && parse_arb_entry_done.fn == FN_W'(f));
    assign admin_unpromised[f] = (parse_all_admin_free[f] > admin_promised_now[f])
        ? parse_all_admin_free[f] - admin_promised_now[f] : '0;
  end

  // The free counts already reflect an entry finishing this cycle, so its promise is dropped
  // here too to keep the pools exact.
  // The entry arrives late, so the free tags are counted for both cases and the entry only
  // selects between them.
  assign io_entry_done   = parse_arb_entry_done_valid && !parse_arb_entry_done.admin;
  assign io_promised_now = io_promised - TAG_W'(io_entry_done);
  assign io_free_kept    = (parse_all_io_free > io_promised)
      ? parse_all_io_free - io_promised : '0;
  assign io_free_done    = (io_promised != '0 && parse_all_io_free >= io_promised)
      ? parse_all_io_free - io_promised + 1'b1 : '0;
  assign io_unpromised   = io_entry_done ? io_free_done : io_free_kept;

  // Remember each grant until its claim is done
  assign grant_note = '{
          admin: grant_admin,
          weighted: grant_weighted,
          fn: grant_fn,
          class_id: grant_class
      };

  mbo_fifo #(
      .WIDTH($bits(grant_note_t)),
      .DEPTH(FETCH_SLOTS)
  ) u_note_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (note_ready),
      .in_data  (grant_note),
      .out_valid(note_valid),
      .out_ready(qctx_arb_claim_done_valid),
      .out_data (done_note),
      .count    (note_count)
  );

  assign done_admin    = done_note.admin;
  assign done_weighted = done_note.weighted;
  assign done_fn       = done_note.fn;
  assign done_class    = done_note.class_id;
  assign done_unused   = qctx_arb_claim_done.limit - qctx_arb_claim_done.count;

  // Mark queues in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (grant || qctx_arb_claim_done_valid) begin
      in_flight <= (in_flight & ~(NUM_QUEUES'(qctx_arb_claim_done_valid) << qctx_arb_claim_done.gq))
          | grant_queues;
    end
  end

  // Count free fetch slots per class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_slot_credit    <= CREDIT_W'(FETCH_IO_SLOTS);
      admin_slot_credit <= CREDIT_W'(FETCH_ADMIN_SLOTS);
    end else begin
      if ((grant && !grant_admin) != fetch_arb_slot_free[0]) begin
        io_slot_credit <= fetch_arb_slot_free[0] ? io_slot_credit + 1'b1 : io_slot_credit - 1'b1;
      end
      if ((grant && grant_admin) != fetch_arb_slot_free[1]) begin
        admin_slot_credit <= fetch_arb_slot_free[1] ? admin_slot_credit + 1'b1
            : admin_slot_credit - 1'b1;
      end
    end
  end

  // Count promised tags per pool
  // The grant is settled late in the cycle, so the claim of the picked function's I/O offer is
  // added ahead of it and the grant only selects between the two counts.
  always_comb begin
    io_claim = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      io_claim = io_claim | (offer_io_fn[f] ? io_limit[f] : '0);
    end
  end

  assign io_promised_kept = io_promised
      - ((qctx_arb_claim_done_valid && !done_note.admin) ? TAG_W'(done_unused) : '0)
      - TAG_W'(parse_arb_entry_done_valid && !parse_arb_entry_done.admin);
  assign io_promised_claimed = io_promised_kept + TAG_W'(io_claim);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_promised <= '0;
    end else begin
      io_promised <= grant ? io_promised_claimed : io_promised_kept;
    end
  end

  // Each admin pool adds its own offer ahead of the grant in the same way
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_admin_pool
    logic                    finished;
    logic                    parsed;
    logic [ADMIN_FREE_W-1:0] kept;
    logic [ADMIN_FREE_W-1:0] claimed;

    assign finished = qctx_arb_claim_done_valid && done_note.admin && done_note.fn == FN_W'(f);
    assign parsed = parse_arb_entry_done_valid && parse_arb_entry_done.admin
        && parse_arb_entry_done.fn == FN_W'(f);
    assign kept = admin_promised[f] - (finished ? ADMIN_FREE_W'(done_unused) : '0)
        - ADMIN_FREE_W'(parsed);
    assign claimed = kept + ADMIN_FREE_W'(admin_limit[f]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admin_promised[f] <= '0;
      end else begin
        admin_promised[f] <= (grant && offer_admin_fn[f]) ? claimed : kept;
      end
    end
  end

endmodule

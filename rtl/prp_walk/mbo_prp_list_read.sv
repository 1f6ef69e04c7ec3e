// PRP list read return

module mbo_prp_list_read
  import mbo_pkg::*;
  import mbo_prp_walk_pkg::*;
#(
    parameter  int NUM_SLOTS    = LIST_SLOTS,
    localparam int SLOT_INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1,
    localparam int BANK_ADDR_W  = SLOT_INDEX_W + LIST_BEAT_W
) (
    input logic clk,
    input logic rst_n,

    // Issued read
    input  logic                           issue_valid,
    input  mbo_list_read_t                 issue_read,
    output logic           [LIST_ID_W-1:0] id_pick,
    output logic                           id_available,

    // Slot liveness
    input logic [NUM_SLOTS-1:0]                 slot_open,
    input logic [NUM_SLOTS-1:0][WALK_GEN_W-1:0] slot_gen,

    // Host port read data
    input logic   r_valid,
    input mbo_r_t r,

    // Checked beat and cache fill
    output mbo_list_beat_t                   beat,
    output logic                             fill_pending,
    output logic                             fill_write,
    output logic           [LIST_BANK_W-1:0] fill_bank,
    output logic           [BANK_ADDR_W-1:0] fill_addr,
    output logic           [    HDATA_W-1:0] fill_data
);

  localparam int ENTRY_W = WALK_ENTRY_W;
  localparam int GROUP_SLOTS = LIST_GROUP_SLOTS;
  localparam int GROUP_W = LIST_GROUP_W;
  localparam int BEAT_SLOTS = LIST_BEAT_SLOTS;
  localparam int LANE_W = LIST_LANE_W;
  localparam int BEAT_W = LIST_BEAT_W;
  localparam int ID_W = LIST_ID_W;

  mbo_list_read_t                   reads          [ID_WALK_NUM];
  logic                             beat_valid_s1;
  logic                             beat_fill_s1;
  logic           [LIST_BANK_W-1:0] beat_bank_s1;
  mbo_r_t                           beat_s1;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit of a read in flight is implied by its beat.
  mbo_list_read_t                   beat_read_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic                             beat_live_s1;
  logic           [    GROUP_W-1:0] beat_base_s1;
  mbo_list_beat_t                   beat_result_s1;

  // Pick the lowest free ID
  always_comb begin
    id_pick      = '0;
    id_available = 1'b0;
    for (int i = ID_WALK_NUM - 1; i >= 0; i--) begin
      if (!reads[i].valid) begin
        id_pick      = ID_W'(i);
        id_available = 1'b1;
      end
    end
  end

  // Register returning beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      beat_s1 <= r;
    end
  end

  // Note the bank of a data beat as it arrives
  // The lookup compares against these flops, which keeps the slot select of the liveness check
  // off the lookup path. A dropped beat still holds up a lookup of its bank for a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_fill_s1 <= 1'b0;
    end else begin
      beat_fill_s1 <= r_valid && !reads[r.id[ID_W-1:0]].chain;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      beat_bank_s1 <= reads[r.id[ID_W-1:0]].bank;
    end
  end

  // Check the entries of a beat
  // A read of a killed slot or an older generation is dropped here, before it can touch the
  // cache or the slot.
  assign beat_read_s1 = reads[beat_s1.id[ID_W-1:0]];
  assign beat_live_s1 = slot_open[SLOT_INDEX_W'(beat_read_s1.slot)] &&
      slot_gen[SLOT_INDEX_W'(beat_read_s1.slot)] == beat_read_s1.gen;
  assign beat_base_s1 = {beat_read_s1.beat, LANE_W'(0)};

  always_comb begin
    logic [HADDR_W-1:0] entry;
    logic [  GROUP_W:0] position;
    beat_result_s1                  = '0;
    beat_result_s1.valid            = beat_valid_s1;
    beat_result_s1.live             = beat_live_s1;
    beat_result_s1.slot             = beat_read_s1.slot;
    beat_result_s1.last             = beat_s1.last;
    beat_result_s1.first            = beat_read_s1.first;
    beat_result_s1.lead             = beat_read_s1.lead;
    beat_result_s1.bank             = beat_read_s1.bank;
    beat_result_s1.chain            = beat_read_s1.chain;
    beat_result_s1.read_error       = beat_s1.resp != RESP_OKAY;
    beat_result_s1.read_error_entry = beat_read_s1.low;
    beat_result_s1.bad_entry_index  = '1;
    for (int lane = BEAT_SLOTS - 1; lane >= 0; lane--) begin
      entry    = beat_s1.data[lane*64+:64];
      position = (GROUP_W + 1)'(beat_base_s1) + (GROUP_W + 1)'(lane);
      if (!beat_read_s1.chain && position >= (GROUP_W + 1)'(beat_read_s1.start) &&
          position < (GROUP_W + 1)'(beat_read_s1.start) + beat_read_s1.count &&
          (entry & list_page_byte_mask(
              beat_read_s1.shift
          )) != '0) begin
        beat_result_s1.bad_entry = 1'b1;
        beat_result_s1.bad_entry_index = beat_read_s1.low +
            ENTRY_W'(position - (GROUP_W + 1)'(beat_read_s1.start));
      end
    end
    if (beat_read_s1.chain || (beat_read_s1.carries_chain &&
                               beat_read_s1.beat == BEAT_W'((GROUP_SLOTS - 1) >> LANE_W))) begin
      entry = beat_s1.data[HDATA_W-64+:64];
      beat_result_s1.chain_found = !beat_result_s1.read_error;
      beat_result_s1.chain_bad = entry[2:0] != '0;
      beat_result_s1.chain_addr = entry[HADDR_W-1:3];
      beat_result_s1.chain_entry  = beat_read_s1.chain ? beat_read_s1.low :
          beat_read_s1.low + ENTRY_W'(beat_read_s1.count);
      if (beat_read_s1.chain) begin
        beat_result_s1.read_error_entry = beat_read_s1.low;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else begin
      beat <= beat_result_s1;
    end
  end

  // Track the reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ID_WALK_NUM; i++) begin
        reads[i] <= '0;
      end
    end else begin
      if (beat_valid_s1) begin
        reads[beat_s1.id[ID_W-1:0]].beat <= beat_read_s1.beat + 1'b1;
        if (beat_s1.last) begin
          reads[beat_s1.id[ID_W-1:0]].valid <= 1'b0;
        end
      end
      if (issue_valid) begin
        reads[id_pick] <= issue_read;
      end
    end
  end

  // Write beats into the cache
  assign fill_pending = beat_fill_s1;
  assign fill_write   = beat_fill_s1 && beat_live_s1;
  assign fill_bank    = beat_bank_s1;
  assign fill_addr  = {SLOT_INDEX_W'(beat_read_s1.slot), beat_read_s1.beat};
  assign fill_data  = beat_s1.data;

endmodule

// Host read mover definitions

package mbo_rd_mover_pkg;
  import mbo_pkg::*;

  // Slots at the build size, one host read ID each
  localparam int RD_SLOTS = ID_RD_NUM;
  localparam int RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int SLOT_BEATS = CHUNK_BYTES / HBEAT_BYTES;
  localparam int BEAT_W = $clog2(SLOT_BEATS);
  localparam int BEAT_COUNT_W = BEAT_W + 1;
  localparam int LANE_W = $clog2(HBEAT_BYTES);
  localparam int DWORDS = HBEAT_BYTES / 4;
  localparam int ROT_W = $clog2(DWORDS);
  localparam int BLOCK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int CHUNK_COUNT_W = LEN_W - BLOCK_SHIFT + 2;
  localparam int OUT_COUNT_W = LEN_W - LANE_W + 1;
  localparam int RELEASE_DEPTH = 64;
  localparam int AR_DEPTH = 8;
  localparam int AR_COUNT_W = $clog2(AR_DEPTH + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_FIFO_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1);

  // Chunk held in a slot
  // A fill entry stands for the rest of a command the walker would not translate. It has no
  // beats and makes the drain finish the command with flagged beats. A cut fill comes from a
  // closed or stopped tag and ends the command with a single flagged beat instead.
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [BEAT_W-1:0]       first_beat;
    logic [BEAT_COUNT_W-1:0] beats;
    logic [ROT_W-1:0]        rot;
    logic                    first;
    logic                    last;
    logic                    fill;
    logic                    cut;
  } rd_slot_t;

  // Read waiting in the AR queue
  typedef struct packed {
    mbo_ax_t              ar;
    logic [TAG_W-1:0]     tag;
    logic [RD_SLOT_W-1:0] slot;
  } rd_ar_entry_t;

  // Host beat moving through the drain
  typedef struct packed {
    logic              valid;
    logic              read;
    logic              error;
    logic              emits;
    logic              last;
    logic [ROT_W-1:0]  rot;
    logic [LANE_W-1:0] tail_bytes;
    logic [TAG_W-1:0]  tag;
  } rd_item_t;

  // Beat on the H2D stream
  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [HSTRB_W-1:0] keep;
    logic               last;
    logic [TAG_W-1:0]   tid;
    logic               user;
  } rd_beat_t;

endpackage

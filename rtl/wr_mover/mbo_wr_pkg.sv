// Write mover types

package mbo_wr_pkg;
  import mbo_pkg::*;

  // Context table and ring sizes
  localparam int WR_CONTEXTS = 32;
  localparam int WR_RING_BEATS = 64;
  localparam int WR_CTX_W = $clog2(WR_CONTEXTS);
  localparam int WR_RING_W = $clog2(WR_RING_BEATS);
  localparam int WR_ID_W = $clog2(ID_WR_NUM);
  localparam int WR_DWORD_W = $clog2(HBEAT_BYTES / 4);
  localparam int WR_LANE_W = $clog2(HBEAT_BYTES);
  localparam int WR_OUT_BEATS_W = $clog2(CHUNK_BYTES / HBEAT_BYTES);
  localparam int WR_AVAIL_W = WR_RING_W + WR_LANE_W + 1;
  localparam int WR_DESC_DEPTH = 8;
  localparam int WR_DESC_COUNT_W = $clog2(WR_DESC_DEPTH + 1);
  localparam int WR_DESC_SERIAL_W = WR_DESC_COUNT_W + 1;

  // Request engine modes
  typedef enum logic [1:0] {
    MODE_LIVE     = 2'd0,
    MODE_FINISHED = 2'd1,
    MODE_DEAD     = 2'd2
  } wr_mode_e;

  // Open chunk context, one tag's beats in its own ring
  // The hold is a translated part of a block whose write waits for the rest of the block.
  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [FN_W-1:0]       fn;
    wr_mode_e              mode;
    logic                  excess_sent;
    logic                  flush;
    logic [WR_RING_W:0]    flush_to;
    logic [WR_RING_W:0]    write;
    logic [WR_RING_W:0]    req;
    logic [WR_DWORD_W-1:0] dword;
    logic [WR_RING_W:0]    free;
    logic                      hold_valid;
    logic [HADDR_W-1:0]        hold_addr;
    logic [WR_RING_W-1:0]      hold_beat;
    logic [WR_DWORD_W-1:0]     hold_dword;
    logic [WR_OUT_BEATS_W-1:0] hold_beats_m1;
    logic [WR_LANE_W-1:0]      hold_lane;
    logic                      hold_out;
    logic                      check;
  } wr_ctx_t;

  // Context answer owed by the walker
  // A probe is a zero-byte request that asks whether the tag is still open. A check is a
  // probe before an eviction, whose open answer leaves the held part in place.
  typedef struct packed {
    logic [WR_CTX_W-1:0]   ctx;
    logic [TAG_W-1:0]      tag;
    logic [WR_RING_W:0]    req;
    logic [WR_DWORD_W-1:0] dword;
    logic                  probe;
    logic                  check;
  } wr_walk_slot_t;

  // One host write or one dropped stretch of a ring
  typedef struct packed {
    logic                      write;
    logic [TAG_W-1:0]          tag;
    logic [FN_W-1:0]           fn;
    logic [HADDR_W-1:0]        addr;
    logic [WR_CTX_W-1:0]       ctx;
    logic [WR_RING_W-1:0]      start_beat;
    logic [WR_DWORD_W-1:0]     start_dword;
    logic [WR_OUT_BEATS_W-1:0] beats_m1;
    logic [WR_LANE_W-1:0]      last_lane;
    logic [WR_RING_W:0]        free_to;
    logic [WR_ID_W-1:0]        id;
  } wr_desc_t;

endpackage

// Host port definitions

package mbo_host_port_pkg;
  import mbo_pkg::*;

  // Client slots, in ID range order on both the read and the write side
  localparam int CLIENTS = 3;
  localparam int CLIENT_W = 2;
  localparam logic [CLIENT_W-1:0] CLIENT_LOW = 2'd0;
  localparam logic [CLIENT_W-1:0] CLIENT_MID = 2'd1;
  localparam logic [CLIENT_W-1:0] CLIENT_HIGH = 2'd2;
  localparam int CLIENT_MID_BASE = ID_FETCH_BASE;
  localparam int CLIENT_HIGH_BASE = ID_WALK_BASE;
  localparam int CLIENT_SPAN_W = 3;

  // Outstanding tracking
  localparam int NUM_IDS = 1 << HID_W;
  localparam int ID_DEPTH = HID_READS;
  localparam int BLOCKED_DEPTH = 8;
  localparam int FN_COUNT_W = 10;
  localparam int ERR_DEPTH = 2;
  localparam int WSTEER_DEPTH = 16;
  localparam int WR_HELD_DEPTH = 8;

  // Record sources
  localparam int ERR_SOURCES = 2;
  localparam int ERR_SOURCE_RD = 0;
  localparam int ERR_SOURCE_WR = 1;

  // AXI burst type
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Name the client that owns an ID
  function automatic logic [CLIENT_W-1:0] client_of(input logic [HID_W-1:0] id);
    if (id >= HID_W'(CLIENT_HIGH_BASE)) begin
      return CLIENT_HIGH;
    end
    if (id >= HID_W'(CLIENT_MID_BASE)) begin
      return CLIENT_MID;
    end
    return CLIENT_LOW;
  endfunction

  // Give the first ID of a client
  function automatic int client_base_of(input logic [CLIENT_W-1:0] client);
    return (client == CLIENT_HIGH) ? CLIENT_HIGH_BASE : (client == CLIENT_MID) ? CLIENT_MID_BASE : 0;
  endfunction

  // Blocked read waiting for its internal response
  typedef struct packed {
    logic [HID_W-1:0]  id;
    logic [HLEN_W-1:0] len;
    logic [FN_W-1:0]   fn;
    logic              stopped;
  } mbo_hport_blocked_rd_t;

  // Blocked write waiting for its internal response
  typedef struct packed {
    logic [HID_W-1:0] id;
    logic [FN_W-1:0]  fn;
  } mbo_hport_blocked_wr_t;

  // Granted write burst steering the W channel
  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic                drop;
  } mbo_hport_wsteer_t;

  // Blocked access record
  function automatic mbo_err_rec_t bme_record(input logic [FN_W-1:0] fn,
                                              input logic [31:0] addr_low);
    mbo_err_rec_t record;
    record      = '0;
    record.code = ERR_BME_BLOCKED;
    record.fn   = fn;
    record.info = addr_low;
    return record;
  endfunction

endpackage

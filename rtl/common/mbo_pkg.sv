// Maribo-NVMe shared definitions

package mbo_pkg;

  // Build limits
  // Widths cover the larger of the two builds, so one set of structs serves both.
  localparam int MAX_FUNCS = 32;
  localparam int FN_W = 5;
  localparam int GQ_W = 9;
  localparam int QID_W = 8;
  localparam int QPTR_W = 16;
  localparam int VEC_W = 9;
  localparam int EPOCH_W = 4;
  localparam int CQ_GEN_W = 4;

  // PF build
  localparam int PF_FUNCS = 1;
  localparam int PF_IOQ_PER_FUNC = 128;

  // SR-IOV build
  localparam int SRIOV_FUNCS = 32;
  localparam int SRIOV_IOQ_PER_FUNC = 8;

  // Tags
  // The admin pool is 64 tags for the one function of the PF build and eight per function in
  // the SR-IOV build. Size per-tag storage with num_tags_of() of the build.
  localparam int TAG_W = 11;
  localparam int IO_TAGS = 1024;
  localparam int ADMIN_TAGS_PF = 64;
  localparam int ADMIN_TAGS_PER_VF = 8;
  localparam int ADMIN_TAGS_MAX = SRIOV_FUNCS * ADMIN_TAGS_PER_VF;
  localparam int NUM_TAGS_MAX = IO_TAGS + ADMIN_TAGS_MAX;
  localparam int ADMIN_TAG_BASE = IO_TAGS;

  // Transfers
  localparam int LEN_W = 22;
  localparam int MAX_XFER_BYTES = 2 * 1024 * 1024;
  localparam int CHUNK_BYTES = 512;
  localparam int CHUNK_W = 10;
  localparam int LIST_SLOTS = 32;
  localparam int LIST_SLOT_W = 5;
  localparam int MPS_W = 4;
  localparam int MPS_MAX = 4;

  // Host port
  localparam int HADDR_W = 64;
  localparam int HDATA_W = 256;
  localparam int HSTRB_W = HDATA_W / 8;
  localparam int HBEAT_BYTES = HDATA_W / 8;
  localparam int HID_W = 6;
  localparam int HLEN_W = 8;
  localparam logic [2:0] HSIZE_BEAT = 3'd5;
  // Reads the host port keeps outstanding on one ID
  localparam int HID_READS = 4;

  // Host port ID map
  localparam int ID_RD_BASE = 0;
  localparam int ID_RD_NUM = 48;
  localparam int ID_FETCH_BASE = 48;
  localparam int ID_FETCH_NUM = 8;
  localparam int ID_WALK_BASE = 56;
  localparam int ID_WALK_NUM = 8;
  localparam int ID_WR_BASE = 0;
  localparam int ID_WR_NUM = 48;
  localparam int ID_CPL_BASE = 48;
  localparam int ID_CPL_NUM = 8;
  localparam int ID_INTR_BASE = 56;
  localparam int ID_INTR_NUM = 8;

  // Fetch
  localparam int SQE_BYTES = 64;
  localparam int SQE_W = SQE_BYTES * 8;
  localparam int CQE_BYTES = 16;
  localparam int FETCH_IO_SLOTS = 32;
  localparam int FETCH_ADMIN_SLOTS = 4;
  localparam int FETCH_MAX_ENTRIES = 8;
  localparam int CLAIM_W = 4;
  localparam int FETCH_SLOTS = FETCH_IO_SLOTS + FETCH_ADMIN_SLOTS;

  // BAR0
  localparam int BAR_ADDR_W = 14;
  localparam int BAR_DATA_W = 32;
  localparam logic [BAR_ADDR_W-1:0] BAR_DB_BASE = 14'h1000;
  localparam logic [BAR_ADDR_W-1:0] BAR_MSIX_TABLE_BASE = 14'h2000;
  localparam logic [BAR_ADDR_W-1:0] BAR_MSIX_PBA_BASE = 14'h3000;

  // Namespaces and opcode tables
  localparam int NS_PER_FUNC = 16;
  localparam int NSID_W = 4;
  localparam int OPCODE_W = 8;

  // Status field (CQE DW3 bits 31:17)
  localparam int STATUS_W = 15;

  // AXI responses
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } mbo_resp_e;

  // Data direction
  typedef enum logic [1:0] {
    DIR_NONE = 2'd0,
    DIR_H2D  = 2'd1,
    DIR_D2H  = 2'd2,
    DIR_BIDI = 2'd3
  } mbo_dir_e;

  // Length rule of an opcode table entry
  typedef enum logic [1:0] {
    LEN_NONE   = 2'd0,
    LEN_BLOCKS = 2'd1,
    LEN_FIXED  = 2'd2,
    LEN_DWORDS = 2'd3
  } mbo_len_rule_e;

  // Priority class of an I/O SQ
  typedef enum logic [1:0] {
    CLASS_URGENT = 2'd0,
    CLASS_HIGH   = 2'd1,
    CLASS_MEDIUM = 2'd2,
    CLASS_LOW    = 2'd3
  } mbo_class_e;

  // Error and event record codes
  typedef enum logic [7:0] {
    ERR_NONE            = 8'h00,
    ERR_DB_RANGE        = 8'h01,
    ERR_DB_DELETED      = 8'h02,
    ERR_DB_VALUE        = 8'h03,
    ERR_DB_SQ_OVERRUN   = 8'h04,
    ERR_DB_CQ_OVERRUN   = 8'h05,
    ERR_BAR_ACCESS      = 8'h06,
    ERR_FETCH_READ      = 8'h10,
    ERR_ENTRY_DISCARDED = 8'h11,
    ERR_CMD_OPCODE      = 8'h20,
    ERR_CMD_FIELD       = 8'h21,
    ERR_CMD_NAMESPACE   = 8'h22,
    ERR_CMD_PRP_OFFSET  = 8'h23,
    ERR_CMD_LENGTH      = 8'h24,
    ERR_CMD_SQ_DELETING = 8'h25,
    ERR_LIST_READ       = 8'h30,
    ERR_LIST_ENTRY      = 8'h31,
    ERR_DATA_READ       = 8'h32,
    ERR_DATA_WRITE      = 8'h33,
    ERR_D2H_CLOSED      = 8'h34,
    ERR_D2H_EXCESS      = 8'h35,
    ERR_CPL_TAG         = 8'h40,
    ERR_CPL_STALE       = 8'h41,
    ERR_CQE_WRITE       = 8'h42,
    ERR_MSIX_WRITE      = 8'h43,
    ERR_CPL_CQ_ABSENT   = 8'h44,
    ERR_BME_BLOCKED     = 8'h50,
    EVT_ENABLED         = 8'h60,
    EVT_ENABLE_FAILED   = 8'h61,
    EVT_DISABLED        = 8'h62,
    EVT_SHUTDOWN_DONE   = 8'h63,
    EVT_SHUTDOWN_REQ    = 8'h64,
    EVT_FLR_DONE        = 8'h65
  } mbo_err_code_e;

  // Data error kind reported to the completion engine
  typedef enum logic [1:0] {
    DERR_NONE     = 2'd0,
    DERR_TRANSFER = 2'd1,
    DERR_LIST     = 2'd2
  } mbo_data_err_e;

  // NVMe status values the front end substitutes for success
  localparam logic [STATUS_W-1:0] STATUS_SUCCESS = 15'h0000;
  localparam logic [STATUS_W-1:0] STATUS_DATA_XFER_ERROR = 15'h0004;
  localparam logic [STATUS_W-1:0] STATUS_PRP_OFFSET_INVALID = 15'h0013;

  // Firmware control operations
  typedef enum logic [3:0] {
    FWC_NOP           = 4'd0,
    FWC_CREATE_CQ     = 4'd1,
    FWC_CREATE_SQ     = 4'd2,
    FWC_DELETE_SQ     = 4'd3,
    FWC_DELETE_CQ     = 4'd4,
    FWC_SET_OPCODE    = 4'd5,
    FWC_SET_NAMESPACE = 4'd6,
    FWC_SET_ARB       = 4'd7,
    FWC_SET_FN_ARB    = 4'd8,
    FWC_SET_COALESCE  = 4'd9,
    FWC_SET_TICK      = 4'd10,
    FWC_READ_STATUS   = 4'd11,
    FWC_SHUTDOWN_ACK  = 4'd12
  } mbo_fwc_op_e;

  // Firmware control response status
  typedef enum logic [3:0] {
    FWS_OK           = 4'd0,
    FWS_BAD_QID      = 4'd1,
    FWS_QUEUE_EXISTS = 4'd2,
    FWS_QUEUE_ABSENT = 4'd3,
    FWS_CQ_ABSENT    = 4'd4,
    FWS_BAD_SIZE     = 4'd5,
    FWS_BAD_VECTOR   = 4'd6,
    FWS_BAD_PARAM    = 4'd7,
    FWS_NOT_READY    = 4'd8,
    FWS_BAD_OP       = 4'd9
  } mbo_fwc_status_e;

  // Status registers readable through FWC_READ_STATUS
  typedef enum logic [3:0] {
    STAT_ERR_OVERFLOW = 4'd0,
    STAT_IO_TAGS_FREE = 4'd1,
    STAT_ADMIN_TAGS_FREE = 4'd2,
    STAT_FN_STATE = 4'd3
  } mbo_stat_sel_e;

  // Configuration targets broadcast by the controller
  typedef enum logic [3:0] {
    CFG_OPCODE_ADMIN = 4'd0,
    CFG_OPCODE_IO    = 4'd1,
    CFG_NAMESPACE    = 4'd2,
    CFG_ARB          = 4'd3,
    CFG_FN_ARB       = 4'd4,
    CFG_COALESCE     = 4'd5,
    CFG_TICK         = 4'd6,
    CFG_COALESCE_FN  = 4'd7
  } mbo_cfg_target_e;

  // SQ context operations
  typedef enum logic [2:0] {
    SQOP_CREATE = 3'd0,
    SQOP_DELETE = 3'd1,
    SQOP_TAIL   = 3'd2,
    SQOP_CLAIM  = 3'd3,
    SQOP_RETIRE = 3'd4,
    SQOP_HEAD   = 3'd5,
    SQOP_FINISH = 3'd6
  } mbo_sqop_e;

  // CQ context operations
  typedef enum logic [1:0] {
    CQOP_CREATE = 2'd0,
    CQOP_DELETE = 2'd1,
    CQOP_HEAD   = 2'd2,
    CQOP_POST   = 2'd3
  } mbo_cqop_e;

  // Queue operations from the controller
  typedef enum logic [1:0] {
    QOP_CREATE_SQ = 2'd0,
    QOP_CREATE_CQ = 2'd1,
    QOP_DELETE_SQ = 2'd2,
    QOP_DELETE_CQ = 2'd3
  } mbo_qop_e;

  // Top-level port payloads

  // Command stream beat
  typedef struct packed {
    logic [SQE_W-1:0] sqe;
    logic [TAG_W-1:0] tag;
    logic [FN_W-1:0]  fn;
    logic [QID_W-1:0] qid;
    logic [LEN_W-1:0] length;
  } mbo_cmd_t;

  // Admin mailbox entry
  typedef struct packed {
    logic [SQE_W-1:0] sqe;
    logic [TAG_W-1:0] tag;
    logic [FN_W-1:0]  fn;
    logic [LEN_W-1:0] length;
    logic [7:0]       check;
  } mbo_mbx_t;

  // Completion request from the back end or firmware
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [STATUS_W-1:0] status;
    logic [31:0]         dw0;
    logic [31:0]         dw1;
  } mbo_cpl_req_t;

  // Error and event record
  typedef struct packed {
    logic [7:0]       code;
    logic [FN_W-1:0]  fn;
    logic [QID_W-1:0] qid;
    logic [TAG_W-1:0] tag;
    logic [31:0]      info;
    logic             tag_valid;
  } mbo_err_rec_t;

  localparam int ERR_REC_W = $bits(mbo_err_rec_t);

  // Firmware control request
  typedef struct packed {
    logic [3:0]         op;
    logic [FN_W-1:0]    fn;
    logic [QID_W-1:0]   qid;
    logic [HADDR_W-1:0] addr;
    logic [15:0]        size;
    logic [15:0]        aux;
    logic [7:0]         flags;
    logic [31:0]        data;
  } mbo_fwc_req_t;

  // Firmware control response
  typedef struct packed {
    logic [3:0]  status;
    logic [31:0] data;
  } mbo_fwc_rsp_t;

  // Flags of FWC_CREATE_SQ and FWC_CREATE_CQ
  localparam int FWC_FLAG_PC = 0;
  localparam int FWC_FLAG_IEN = 1;
  localparam int FWC_FLAG_CLASS_LSB = 2;

  // Internal interfaces

  // Controller register fields
  typedef struct packed {
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic       en;
  } mbo_cc_t;

  typedef struct packed {
    logic [1:0] shst;
    logic       cfs;
    logic       rdy;
  } mbo_csts_t;

  // CC write event with the admin queue registers of that function
  typedef struct packed {
    logic [FN_W-1:0]    fn;
    mbo_cc_t            cc;
    logic [11:0]        asqs;
    logic [11:0]        acqs;
    logic [HADDR_W-1:0] asq;
    logic [HADDR_W-1:0] acq;
  } mbo_cc_evt_t;

  // Function state published by the controller
  typedef struct packed {
    logic               resetting;
    logic               ready;
    logic               disabling;
    logic               quiesce;
    logic [EPOCH_W-1:0] epoch;
  } mbo_fn_state_t;

  // Configuration write broadcast
  typedef struct packed {
    logic [3:0]      target;
    logic [FN_W-1:0] fn;
    logic [8:0]      index;
    logic [31:0]     data;
  } mbo_cfg_wr_t;

  // Opcode table entry (CFG_OPCODE_* data bits)
  typedef struct packed {
    logic [21:0] fixed_dwords;
    logic [1:0]  len_rule;
    logic [1:0]  dir;
    logic        supported;
  } mbo_opcode_ent_t;

  // Namespace table entry (CFG_NAMESPACE data bits)
  typedef struct packed {
    logic [1:0] lbads;
    logic       valid;
  } mbo_ns_ent_t;

  // BAR0 access forwarded to the interrupt block
  typedef struct packed {
    logic                  write;
    logic [FN_W-1:0]       fn;
    logic [BAR_ADDR_W-1:0] addr;
    logic [BAR_DATA_W-1:0] wdata;
    logic [3:0]            wstrb;
  } mbo_bar_req_t;

  // Doorbell commit from the pending-tail table
  typedef struct packed {
    logic              is_cq;
    logic [GQ_W-1:0]   gq;
    logic [QPTR_W-1:0] value;
  } mbo_db_commit_t;

  // Queue existence and size for the pending-tail table
  typedef struct packed {
    logic              is_cq;
    logic [GQ_W-1:0]   gq;
    logic              exists;
    logic [QPTR_W-1:0] size_m1;
  } mbo_qinfo_t;

  // Queue create and delete from the controller
  typedef struct packed {
    logic [1:0]         op;
    logic [GQ_W-1:0]    gq;
    logic [FN_W-1:0]    fn;
    logic [HADDR_W-1:0] base;
    logic [QPTR_W-1:0]  size_m1;
    logic [GQ_W-1:0]    cq_gq;
    logic [VEC_W-1:0]   vector;
    logic               ien;
    logic [1:0]         prio;
  } mbo_qop_t;

  // Claim request from the arbiter
  typedef struct packed {
    logic [GQ_W-1:0]    gq;
    logic [CLAIM_W-1:0] limit;
  } mbo_claim_req_t;

  // Claim outcome for the arbiter
  typedef struct packed {
    logic [GQ_W-1:0]    gq;
    logic [CLAIM_W-1:0] limit;
    logic [CLAIM_W-1:0] count;
  } mbo_claim_done_t;

  // Claim outcome for the fetcher
  typedef struct packed {
    logic [GQ_W-1:0]    gq;
    logic [FN_W-1:0]    fn;
    logic [QID_W-1:0]   qid;
    logic [HADDR_W-1:0] addr;
    logic [QPTR_W-1:0]  index;
    logic [CLAIM_W-1:0] count;
  } mbo_claim_t;

  // Retire of a completed fetch
  typedef struct packed {
    logic [GQ_W-1:0]    gq;
    logic [CLAIM_W-1:0] count;
    logic               failed;
  } mbo_retire_t;

  // Fetched entry for the parser
  // A dropped entry belongs to a claim overtaken by a disable and is discarded with a record.
  // A failed entry came from a read that returned an error and is discarded silently, because
  // the fetcher reports the read once.
  typedef struct packed {
    logic [SQE_W-1:0]   sqe;
    logic [GQ_W-1:0]    gq;
    logic [FN_W-1:0]    fn;
    logic [QID_W-1:0]   qid;
    logic [EPOCH_W-1:0] epoch;
    logic               drop;
    logic               failed;
  } mbo_sqe_t;

  // Entry leaving the fetch path (one per claimed entry)
  typedef struct packed {
    logic            admin;
    logic            took_tag;
    logic [FN_W-1:0] fn;
  } mbo_entry_done_t;

  // Tag returned to the pool
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FN_W-1:0]  fn;
  } mbo_tag_free_t;

  // PRP registration for the walker
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [FN_W-1:0]        fn;
    logic [HADDR_W-1:0]     prp1;
    logic [HADDR_W-1:0]     prp2;
    logic [LEN_W-1:0]       length;
    logic [MPS_W-1:0]       mps;
    logic                   list;
    logic [LIST_SLOT_W-1:0] list_slot;
  } mbo_prp_reg_t;

  // Released H2D command for the read mover
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FN_W-1:0]  fn;
    logic [LEN_W-1:0] length;
  } mbo_h2d_release_t;

  // Chunk request to the walker
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [CHUNK_W-1:0] max_bytes;
  } mbo_chunk_req_t;

  // Chunk translation status
  typedef enum logic [1:0] {
    CHUNK_OK     = 2'd0,
    CHUNK_CLOSED = 2'd1,
    CHUNK_ERROR  = 2'd2
  } mbo_chunk_status_e;

  // Chunk translation from the walker
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FN_W-1:0]    fn;
    logic [HADDR_W-1:0] addr;
    logic [CHUNK_W-1:0] length;
    logic               last;
    logic [1:0]         status;
  } mbo_chunk_rsp_t;

  // Tag reference between the completion engine and the data units
  typedef struct packed {logic [TAG_W-1:0] tag;} mbo_tag_t;

  // Data error seen for a tag
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0]       kind;
  } mbo_data_err_t;

  // Command table entry written at parse
  typedef struct packed {
    logic [FN_W-1:0]     fn;
    logic [EPOCH_W-1:0]  epoch;
    logic [GQ_W-1:0]     gq;
    logic [QID_W-1:0]    qid;
    logic [15:0]         cid;
    logic [GQ_W-1:0]     cq_gq;
    logic [CQ_GEN_W-1:0] cq_gen;
    logic [OPCODE_W-1:0] opcode;
    logic [1:0]          dir;
    logic [LEN_W-1:0]    length;
  } mbo_cmd_ent_t;

  // Completion claim reply from the command table
  typedef struct packed {
    logic         owned;
    logic         stale;
    mbo_cmd_ent_t entry;
  } mbo_cpl_claim_rsp_t;

  // SQ head read reply
  typedef struct packed {
    logic              valid;
    logic [QPTR_W-1:0] head;
    logic [GQ_W-1:0]   cq_gq;
  } mbo_head_rsp_t;

  // CQ post reply
  typedef struct packed {
    logic               valid;
    logic               full;
    logic [HADDR_W-1:0] addr;
    logic               phase;
    logic [VEC_W-1:0]   vector;
    logic               ien;
  } mbo_post_rsp_t;

  // Acknowledged CQE for the interrupt block
  typedef struct packed {
    logic [FN_W-1:0]  fn;
    logic [GQ_W-1:0]  cq_gq;
    logic [VEC_W-1:0] vector;
    logic             ien;
  } mbo_cqe_done_t;

  // Host port client channels
  typedef struct packed {
    logic [HID_W-1:0]   id;
    logic [HADDR_W-1:0] addr;
    logic [HLEN_W-1:0]  len;
    logic [FN_W-1:0]    fn;
  } mbo_ax_t;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [HSTRB_W-1:0] strb;
    logic               last;
  } mbo_w_t;

  typedef struct packed {
    logic [HID_W-1:0]   id;
    logic [HDATA_W-1:0] data;
    logic [1:0]         resp;
    logic               last;
  } mbo_r_t;

  typedef struct packed {
    logic [HID_W-1:0] id;
    logic [1:0]       resp;
  } mbo_b_t;

  // Tag pool sizes of a build
  function automatic int admin_tags_of(input int funcs);
    return (funcs == 1) ? ADMIN_TAGS_PF : funcs * ADMIN_TAGS_PER_VF;
  endfunction

  function automatic int num_tags_of(input int funcs);
    return IO_TAGS + admin_tags_of(funcs);
  endfunction

  // Queue index helpers
  function automatic logic [GQ_W-1:0] global_queue(
      input logic [FN_W-1:0] fn, input logic [QID_W-1:0] qid, input int queues_per_func);
    return GQ_W'(fn * queues_per_func) + GQ_W'(qid);
  endfunction

  // RAM macro shapes
  // A wrapper lists its macros by the SHAPE index of its macro module, with unused entries zero.
  localparam int RAM_SHAPES_MAX = 16;

  typedef int ram_shape_table_t[RAM_SHAPES_MAX];

  function automatic int ram_ceil_div(input int numerator, input int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Take the fewest macros padding at most 25 percent, else the fewest padded bits
  function automatic int ram_select_shape(input int depth, input int width, input int shape_count,
                                          input ram_shape_table_t shape_depths,
                                          input ram_shape_table_t shape_widths);
    int     best_shape;
    int     best_tiles;
    longint best_bits;
    bit     best_fits;
    best_shape = 0;
    best_tiles = 0;
    best_bits  = 0;
    best_fits  = 1'b0;
    for (int shape = 0; shape < shape_count; shape++) begin
      int     shape_depth;
      int     shape_width;
      int     tiles;
      longint bits;
      bit     fits;
      bit     better;
      shape_depth = shape_depths[shape];
      shape_width = shape_widths[shape];
      tiles = ram_ceil_div(depth, shape_depth) * ram_ceil_div(width, shape_width);
      bits = longint'(tiles) * longint'(shape_depth) * longint'(shape_width);
      fits = 4 * bits <= 5 * longint'(depth) * longint'(width);
      if (shape == 0) begin
        better = 1'b1;
      end else if (fits != best_fits) begin
        better = fits;
      end else if (fits) begin
        better = (tiles < best_tiles) || (tiles == best_tiles && bits < best_bits);
      end else begin
        better = (bits < best_bits) || (bits == best_bits && tiles < best_tiles);
      end
      if (better) begin
        best_shape = shape;
        best_tiles = tiles;
        best_bits  = bits;
        best_fits  = fits;
      end
    end
    return best_shape;
  endfunction

endpackage

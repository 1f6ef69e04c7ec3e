// Maribo-NVMe testbench package

`timescale 1ps / 1ps

package mbo_tb_pkg;

  import mbo_pkg::*;

  // Build shape
`ifdef MBO_SRIOV
  localparam int TB_FUNCS = SRIOV_FUNCS;
  localparam int TB_IOQ_PER_FUNC = SRIOV_IOQ_PER_FUNC;
`else
  localparam int TB_FUNCS = PF_FUNCS;
  localparam int TB_IOQ_PER_FUNC = PF_IOQ_PER_FUNC;
`endif
  localparam int TB_QUEUES_PER_FUNC = TB_IOQ_PER_FUNC + 1;

  // Clock and drive timing
  // Models sample just before the rising edge and drive just after it, so no value races the
  // DUT's own edge.
  localparam int TB_PERIOD_PS = 1739;
  localparam int TB_DRIVE_PS = 100;
  localparam int TB_SAMPLE_PS = TB_PERIOD_PS - 100;

  // NVMe status codes used by the models
  localparam bit [14:0] NVME_SC_INVALID_OPCODE = 15'h0001;
  localparam bit [14:0] NVME_SC_INVALID_FIELD = 15'h0002;
  localparam bit [14:0] NVME_SC_INTERNAL = 15'h0006;
  localparam bit [14:0] NVME_SC_ABORT_SQ_DELETION = 15'h0008;
  localparam bit [14:0] NVME_SC_INVALID_NAMESPACE = 15'h000B;
  localparam bit [14:0] NVME_SC_SEQUENCE_ERROR = 15'h000C;
  localparam bit [14:0] NVME_SC_PRP_OFFSET = 15'h0013;
  localparam bit [14:0] NVME_SC_CQ_INVALID = 15'h0100;
  localparam bit [14:0] NVME_SC_INVALID_QID = 15'h0101;
  localparam bit [14:0] NVME_SC_INVALID_QSIZE = 15'h0102;
  localparam bit [14:0] NVME_SC_INVALID_VECTOR = 15'h0108;

  typedef class mbo_env;
  typedef class mbo_backend;
  typedef class mbo_firmware;

  // Back end data content
  // The reference model calls the same function, so D2H bytes never need to be recorded.
  function automatic byte unsigned mbo_d2h_byte(bit [31:0] nsid, bit [63:0] slba,
                                               int unsigned offset);
    bit [63:0] hash;
    hash = {nsid, offset} ^ (slba * 64'hD6E8_FEB8_6659_FD93);
    hash = (hash ^ (hash >> 32)) * 64'hD6E8_FEB8_6659_FD93;
    hash = hash ^ (hash >> 29);
    return hash[7:0] ^ hash[31:24];
  endfunction

  // Host memory content before the first write
  function automatic byte unsigned mbo_mem_pattern(longint unsigned addr);
    bit [63:0] hash;
    hash = (addr ^ (addr >> 31)) * 64'h9E37_79B9_7F4A_7C15;
    return hash[63:56] ^ hash[39:32];
  endfunction

  // NVMe status for an error record that firmware completes
  function automatic bit mbo_err_status(bit [7:0] code, output bit [14:0] status);
    status = NVME_SC_INTERNAL;
    case (code)
      ERR_CMD_OPCODE: status = NVME_SC_INVALID_OPCODE;
      ERR_CMD_FIELD: status = NVME_SC_INVALID_FIELD;
      ERR_CMD_NAMESPACE: status = NVME_SC_INVALID_NAMESPACE;
      ERR_CMD_PRP_OFFSET: status = NVME_SC_PRP_OFFSET;
      ERR_CMD_LENGTH: status = NVME_SC_INVALID_FIELD;
      ERR_CMD_SQ_DELETING: status = NVME_SC_ABORT_SQ_DELETION;
      ERR_LIST_READ: status = STATUS_DATA_XFER_ERROR;
      ERR_LIST_ENTRY: status = NVME_SC_PRP_OFFSET;
      default: return 0;
    endcase
    return 1;
  endfunction

  // NVMe status for a firmware control response
  function automatic bit [14:0] mbo_fws_status(bit [3:0] fws);
    case (fws)
      FWS_OK: return 15'h0000;
      FWS_BAD_QID, FWS_QUEUE_EXISTS, FWS_QUEUE_ABSENT: return NVME_SC_INVALID_QID;
      FWS_CQ_ABSENT: return NVME_SC_CQ_INVALID;
      FWS_BAD_SIZE: return NVME_SC_INVALID_QSIZE;
      FWS_BAD_VECTOR: return NVME_SC_INVALID_VECTOR;
      FWS_BAD_PARAM: return NVME_SC_INVALID_FIELD;
      FWS_NOT_READY: return NVME_SC_SEQUENCE_ERROR;
      default: return NVME_SC_INTERNAL;
    endcase
  endfunction

  // SQE field access
  function automatic bit [31:0] mbo_sqe_dword(logic [SQE_W-1:0] sqe, int unsigned index);
    return sqe[32*index+:32];
  endfunction

  // Percent draw
  function automatic bit mbo_chance(int unsigned pct);
    return pct != 0 && $urandom_range(0, 99) < pct;
  endfunction

  `include "mbo_wait.svh"
  `include "mbo_mem_access.svh"
  `include "mbo_host_mem.svh"
  `include "mbo_bar_driver.svh"
  `include "mbo_cpl_port.svh"
  `include "mbo_d2h_port.svh"
  `include "mbo_offer_tracker.svh"
  `include "mbo_backend.svh"
  `include "mbo_firmware.svh"
  `include "mbo_msix_rx.svh"
  `include "mbo_env.svh"
  `include "mbo_smoke.svh"
  `include "mbo_env_selftest.svh"
  `include "../tests/mbo_tests_inc.svh"

endpackage

// Fetcher invariant checker

module mbo_sq_fetch_fv_inv_sva
  import mbo_pkg::*;
  import mbo_sq_fetch_fv_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic [CHECKS-1:0]              check_need,
    input logic [CHECKS-1:0][CHECK_W-1:0] check_seen,
    input logic [CHECKS-1:0][CHECK_W-1:0] check_due
);

  /* verilator lint_off SYNCASYNCNET */

  // Name a check by its group and place
  function automatic string check_name(input int k);
    if (k >= C_BUFFER) return $sformatf("buffer word %0d", k - C_BUFFER);
    if (k >= C_SHARED_ENTRY) return $sformatf("shared ID class queue entry %0d", k - C_SHARED_ENTRY);
    if (k >= C_RETIRE_ENTRY) return $sformatf("retire entry %0d", k - C_RETIRE_ENTRY);
    if (k >= C_OUT_ENTRY)
      return $sformatf(
          "parser queue %0d entry %0d",
          (k - C_OUT_ENTRY) / INV_OUT_DEPTH,
          (k - C_OUT_ENTRY) % INV_OUT_DEPTH
      );
    if (k >= C_CLASS) return $sformatf("class of slot %0d", k - C_CLASS);
    if (k >= C_NUMBER) return $sformatf("entry number of slot %0d", k - C_NUMBER);
    if (k >= C_UNRETIRED_LIVE) return $sformatf("unretired slot %0d", k - C_UNRETIRED_LIVE);
    if (k >= C_DONE) return $sformatf("read done of slot %0d", k - C_DONE);
    if (k >= C_DRAINED) return $sformatf("drained slot %0d", k - C_DRAINED);
    if (k >= C_ARRIVED) return $sformatf("arrived slot %0d", k - C_ARRIVED);
    if (k >= C_WORD) return $sformatf("claim of slot %0d", k - C_WORD);
    if (k >= C_META) return $sformatf("record of slot %0d", k - C_META);
    if (k >= C_HOST_WINDOW) return $sformatf("host read window of slot %0d", k - C_HOST_WINDOW);
    if (k >= C_HOST_READ) return $sformatf("host read of slot %0d", k - C_HOST_READ);
    if (k >= C_RX) return $sformatf("beat position of ID %0d", k - C_RX);
    if (k >= C_HOST_BEAT) return $sformatf("host beat of ID %0d", k - C_HOST_BEAT);
    if (k >= C_HOST_HEAD) return $sformatf("host head of ID %0d", k - C_HOST_HEAD);
    if (k >= C_HOST_COUNT) return $sformatf("host reads of ID %0d", k - C_HOST_COUNT);
    if (k >= C_HOST_TAIL) return $sformatf("host tail of ID %0d", k - C_HOST_TAIL);
    if (k >= C_AR_ENTRY + INV_LOW_DEPTH + INV_SHARED_IO_DEPTH)
      return $sformatf(
          "admin read queue entry %0d", k - C_AR_ENTRY - INV_LOW_DEPTH - INV_SHARED_IO_DEPTH
      );
    if (k >= C_AR_ENTRY + INV_LOW_DEPTH)
      return $sformatf("shared ID I/O read queue entry %0d", k - C_AR_ENTRY - INV_LOW_DEPTH);
    if (k >= C_AR_ENTRY) return $sformatf("read queue entry %0d", k - C_AR_ENTRY);
    if (k >= C_LIST_ENTRY)
      return $sformatf(
          "slot list %0d place %0d",
          (k - C_LIST_ENTRY) / FETCH_SLOTS,
          (k - C_LIST_ENTRY) % FETCH_SLOTS
      );
    if (k >= C_POP_ENTRY) return $sformatf("next entry to the parser, class %0d", k - C_POP_ENTRY);
    if (k >= C_OUT_PTRS) return $sformatf("parser queue pointers, class %0d", k - C_OUT_PTRS);
    if (k >= C_OUT_RANGE) return $sformatf("parser queue room, class %0d", k - C_OUT_RANGE);
    if (k >= C_BETWEEN)
      return $sformatf("entries between drain and parser, class %0d", k - C_BETWEEN);
    if (k >= C_IN_FLIGHT)
      return $sformatf("entries in the drain stage, class %0d", k - C_IN_FLIGHT);
    if (k >= C_DRAIN_POS) return $sformatf("drain position, class %0d", k - C_DRAIN_POS);
    if (k >= C_LIST_PTRS) return $sformatf("slot list pointers, class %0d", k - C_LIST_PTRS);
    if (k >= C_LIST_COUNT) return $sformatf("slot list count, class %0d", k - C_LIST_COUNT);
    case (k)
      C_ALLOC: return "I/O allocation pointer";
      C_ADMIN_ALLOC: return "admin allocation pointer";
      C_COUNTS: return "slot counts";
      C_CREDIT: return "slot credit";
      C_AR_COUNT: return "read queue count";
      C_AR_PTRS: return "read queue pointers";
      C_STAGE_HIGH: return "second half in the drain stage";
      C_STAGE_LOW: return "first half in the drain stage";
      C_LOW_HELD: return "held first half";
      C_RETIRE_RANGE: return "retire queue count";
      C_RETIRE_PTRS: return "retire queue pointers";
      C_UNRETIRED_SUM: return "unretired entries of the watched queue";
      C_HELD_SUM: return "held entries of the watched queue";
      C_FILL_SLOT: return "slot of the registered beat";
      C_FILL_DATA: return "registered beat";
      C_ADMIN_TAIL: return "host admin tail";
      C_ADMIN_COUNT: return "host admin reads";
      C_ADMIN_HEAD: return "host admin head";
      C_ADMIN_RX: return "admin beat position";
      C_ORDER_COUNT: return "host class order of the shared ID";
      C_SHARED_COUNT: return "shared ID class queue count";
      C_PORT_VIEW: return "harness view of the read port";
      C_AR_WAIT: return "read offer held";
      default: return $sformatf("check %0d", k);
    endcase
  endfunction

  // Hold every invariant of the table
  for (genvar k = 0; k < CHECKS; k++) begin : g_check
    a_invariant :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_need[k] |-> check_seen[k] == check_due[k])
    else $error("invariant %s: %0h where %0h is due", check_name(k), check_seen[k], check_due[k]);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

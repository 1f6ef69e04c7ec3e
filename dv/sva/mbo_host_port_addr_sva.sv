// Host port address channel checker

module mbo_host_port_addr_sva
  import mbo_pkg::*;
  import mbo_host_port_pkg::*;
#(
    parameter int NUM_FUNCS  = PF_FUNCS,
    parameter bit STOPS      = 1'b0,
    parameter int HELD_DEPTH = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic    [  CLIENTS-1:0] client_valid,
    input logic    [  CLIENTS-1:0] client_ready,
    input mbo_ax_t [  CLIENTS-1:0] client_ax,
    input logic    [MAX_FUNCS-1:0] cfg_bus_master_en,
    input logic    [ID_RD_NUM-1:0] id_stopped,
    input logic                    take,
    input logic                    block,
    input logic    [ CLIENT_W-1:0] grant_index,
    input logic                    queue_block,
    input logic    [    HID_W-1:0] queue_id,
    input logic    [   HLEN_W-1:0] queue_len,
    input logic    [     FN_W-1:0] queue_fn,
    input logic                    queue_stopped,
    input logic                    commit,
    input logic                    held_commit,
    input logic                    settle_valid,
    input logic                    settle_cancel,
    input logic                    m_axi_axvalid,
    input logic                    m_axi_axready,
    input logic    [    HID_W-1:0] m_axi_axid,
    input logic    [  HADDR_W-1:0] m_axi_axaddr,
    input logic    [   HLEN_W-1:0] m_axi_axlen,
    input logic    [     FN_W-1:0] m_axi_axuser
);

  /* verilator lint_off SYNCASYNCNET */

  // Sent addresses between the grant and the offer, with room for the offered one
  localparam int WAIT_DEPTH = 1 << $clog2(HELD_DEPTH + 2);
  localparam int WAIT_W = $clog2(WAIT_DEPTH);
  localparam int WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);

  function automatic logic enabled_of(input logic [MAX_FUNCS-1:0] enables,
                                      input logic [FN_W-1:0] fn);
    return enables[(NUM_FUNCS>1)?fn : '0];
  endfunction

  logic    [     CLIENTS-1:0] taken;
  logic    [    CLIENT_W-1:0] taken_index;
  mbo_ax_t                    taken_ax;
  logic                       taken_enabled;
  logic                       taken_stopped;
  logic    [     NUM_IDS-1:0] stops;
  logic    [     NUM_IDS-1:0] stops_q;
  logic                       held_stopped;
  logic                       take_send;
  logic                       take_block;
  logic                       offer_new;
  logic                       cancel_seen;
  mbo_ax_t                    offered_ax;
  /* verilator lint_off UNUSEDSIGNAL */
  mbo_ax_t                    held_ax;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [WAIT_COUNT_W-1:0] held_count;
  logic    [WAIT_COUNT_W-1:0] commit_held;
  logic                       head_committed;
  logic                       held_enabled;
  logic                       offer_enabled;
  logic                       taken_single;
  logic                       grant_match;
  logic    [WAIT_COUNT_W-1:0] pop_count;

  logic    [   MAX_FUNCS-1:0] enables_q;
  logic                       axvalid_q;
  logic                       axready_q;
  logic                       settle_issue_q;
  logic    [WAIT_COUNT_W-1:0] commit_count;
  logic                       head_committed_q;
  mbo_ax_t                    wait_ax          [WAIT_DEPTH];
  logic    [      WAIT_W-1:0] wait_head;
  logic    [WAIT_COUNT_W-1:0] wait_count;

  // Decode the client handshake
  always_comb begin
    taken       = client_valid & client_ready;
    taken_index = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (taken[c]) begin
        taken_index = CLIENT_W'(c);
      end
    end
  end

  assign taken_ax = client_ax[taken_index];
  assign stops = STOPS ? NUM_IDS'(id_stopped) : '0;
  assign taken_enabled = enabled_of(cfg_bus_master_en, taken_ax.fn);
  assign taken_stopped = taken_index == CLIENT_LOW && stops[taken_ax.id];
  assign take_send = (taken != '0) && taken_enabled && !taken_stopped;
  assign take_block = (taken != '0) && !(taken_enabled && !taken_stopped);

  // Spot the first cycle of each address on offer
  assign offer_new = m_axi_axvalid && (!axvalid_q || axready_q);
  assign offered_ax = '{id: m_axi_axid, addr: m_axi_axaddr, len: m_axi_axlen, fn: m_axi_axuser};

  // Count a blocked-path entry that no disabled grant explains as a cancel
  assign cancel_seen = queue_block && !take_block;
  assign held_ax = wait_ax[wait_head+WAIT_W'(offer_new)];
  assign held_count = wait_count - WAIT_COUNT_W'(offer_new);
  assign held_enabled = enabled_of(cfg_bus_master_en, held_ax.fn);
  assign held_stopped = stops[held_ax.id];
  assign offer_enabled = enabled_of(enables_q, m_axi_axuser);
  assign taken_single = $onehot0(taken);
  assign grant_match = taken_single && take == (taken != '0) && block == take_block &&
      (!take || grant_index == taken_index);
  assign pop_count = WAIT_COUNT_W'(offer_new) + WAIT_COUNT_W'(cancel_seen);

  // Count the held addresses committed by their W beats
  // An address offered in this cycle left the held entries in the last one, committed if the
  // head was committed then.
  assign commit_held = commit_count - WAIT_COUNT_W'(offer_new && head_committed_q);
  assign head_committed = commit_held != '0 || commit;

  // Keep the sent grants that have neither gone on offer nor been cancelled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enables_q        <= '0;
      stops_q          <= '0;
      axvalid_q        <= 1'b0;
      axready_q        <= 1'b0;
      settle_issue_q   <= 1'b0;
      wait_head        <= '0;
      wait_count       <= '0;
      commit_count     <= '0;
      head_committed_q <= 1'b0;
    end else begin
      enables_q        <= cfg_bus_master_en;
      stops_q          <= stops;
      axvalid_q        <= m_axi_axvalid;
      axready_q        <= m_axi_axready;
      settle_issue_q   <= settle_valid && !settle_cancel;
      wait_head        <= wait_head + WAIT_W'(pop_count);
      wait_count       <= wait_count + WAIT_COUNT_W'(take_send) - pop_count;
      commit_count     <= commit_held + WAIT_COUNT_W'(commit);
      head_committed_q <= head_committed;
    end
  end

  always_ff @(posedge clk) begin
    if (take_send) begin
      wait_ax[wait_head+WAIT_W'(wait_count)] <= taken_ax;
    end
  end

  // Grant outputs follow the client handshake
  a_take_kind :
  assert property (@(posedge clk) disable iff (!rst_n) grant_match)
  else $error("grant outputs do not match the client handshake");

  // Nothing is sent while the held entries are full, and nothing is blocked while a held
  // address can still be cancelled, because the cancel would answer it out of grant order
  a_no_grant_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_send |-> held_count < WAIT_COUNT_W'(HELD_DEPTH))
  else $error("address sent while the held entries are full");

  a_block_behind_held :
  assert property (@(posedge clk) disable iff (!rst_n) take_block |-> commit_held == held_count)
  else
    $error(
        "address blocked while %0d of %0d held addresses can be cancelled",
        held_count - commit_held,
        held_count
    );

  a_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_send |-> wait_count < WAIT_COUNT_W'(WAIT_DEPTH))
  else $error("more sent addresses waiting than the address register holds");

  // Sent addresses go on offer in grant order, and only while their function is enabled or
  // once their W beats have begun
  a_offer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_new |-> wait_count != '0 && offered_ax == wait_ax[wait_head])
  else $error("address %h of ID %0d offered out of grant order", m_axi_axaddr, m_axi_axid);

  a_offer_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_new |-> offer_enabled || head_committed_q)
  else $error("address of function %0d offered after its bus master enable cleared", m_axi_axuser);

  // Only held addresses are committed, the oldest first, and the address channel agrees
  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_held < held_count)
  else $error("W beats began for no held address");

  a_commit_known :
  assert property (@(posedge clk) disable iff (!rst_n) held_commit == head_committed)
  else $error("held address commit %0b, %0d committed addresses held", held_commit, commit_held);

  a_offer_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) offer_new |-> !stops_q[m_axi_axid])
  else $error("read of ID %0d offered after its tag was stopped", m_axi_axid);

  // A disabled grant or a stopped read enters the blocked path at once, and only a stopped
  // read of an enabled function goes without a record
  a_block_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_block |-> queue_block && queue_id == taken_ax.id && queue_len == taken_ax.len &&
      queue_fn == taken_ax.fn && queue_stopped == taken_enabled)
  else $error("blocked grant of ID %0d not queued for an internal answer", taken_ax.id);

  // Only an uncommitted waiting address of a disabled function or a stopped read is cancelled
  a_cancel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_seen |-> held_count != '0 && (!held_enabled || held_stopped) && !head_committed &&
      queue_id == held_ax.id && queue_len == held_ax.len && queue_fn == held_ax.fn &&
      queue_stopped == held_enabled)
  else $error("cancel of ID %0d that is not a held address of a disabled function", queue_id);

  // Every sent address settles once, as issued or cancelled
  a_settle_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_cancel == cancel_seen && (!settle_cancel || settle_valid))
  else $error("cancel not settled");

  a_settle_issue :
  assert property (@(posedge clk) disable iff (!rst_n) offer_new == settle_issue_q)
  else $error("settled issue and offered address disagree");

  // An uncommitted held address of a disabled function or a stopped read stays until it is
  // cancelled
  a_held_disabled_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_count != '0 && (!held_enabled || held_stopped) && !head_committed && !cancel_seen
      |=> !offer_new)
  else $error("held address of a disabled function or a stopped read left without a cancel");

  /* verilator lint_on SYNCASYNCNET */

endmodule

// Interrupt coalescer and MSI-X

module mbo_intr
  import mbo_pkg::*;
  import mbo_intr_pkg::*;
#(
    parameter int NUM_FUNCS = PF_FUNCS,
    parameter int IOQ_PER_FUNC = PF_IOQ_PER_FUNC,
    localparam int QUEUES_PER_FUNC = IOQ_PER_FUNC + 1,
    localparam int NUM_VECTORS = NUM_FUNCS * QUEUES_PER_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Register window
    input  logic                          regs_intr_bar_valid,
    output logic                          intr_regs_bar_ready,
    input  mbo_bar_req_t                  regs_intr_bar,
    output logic                          intr_regs_bar_rsp_valid,
    output logic         [BAR_DATA_W-1:0] intr_regs_bar_rdata,

    // Acknowledged CQEs
    input  logic          cpl_intr_cqe_valid,
    output logic          intr_cpl_cqe_ready,
    input  mbo_cqe_done_t cpl_intr_cqe,

    // Host port message writes
    output logic    intr_hport_aw_valid,
    input  logic    hport_intr_aw_ready,
    output mbo_ax_t intr_hport_aw,
    output logic    intr_hport_w_valid,
    input  logic    hport_intr_w_ready,
    output mbo_w_t  intr_hport_w,
    input  logic    hport_intr_b_valid,
    input  mbo_b_t  hport_intr_b,

    // PCIe function config
    input logic [MAX_FUNCS-1:0] cfg_msix_en,
    // verilator lint_off UNUSEDSIGNAL
    // Entries past NUM_FUNCS are unused.
    input logic [MAX_FUNCS-1:0] cfg_msix_fn_mask,
    // verilator lint_on UNUSEDSIGNAL

    // Controller
    input  mbo_fn_state_t [MAX_FUNCS-1:0] ctrl_all_fn_state,
    input  logic                          ctrl_all_cfg_wr_valid,
    input  mbo_cfg_wr_t                   ctrl_all_cfg_wr,
    output logic          [MAX_FUNCS-1:0] intr_ctrl_fn_idle,

    // Error records
    output logic         intr_err_valid,
    input  logic         err_intr_ready,
    output mbo_err_rec_t intr_err_record
);

  localparam int LOCAL_MASKED = (QUEUES_PER_FUNC < LOCAL_MASK_BITS) ? QUEUES_PER_FUNC
      : LOCAL_MASK_BITS;
  localparam int PBA_DWORDS = (QUEUES_PER_FUNC + 31) / 32;
  localparam int FN_INDEX_W = (NUM_FUNCS > 1) ? $clog2(NUM_FUNCS) : 1;
  localparam int VECTOR_INDEX_W = $clog2(NUM_VECTORS);

  typedef enum logic [2:0] {
    BAR_IDLE,
    BAR_DECODE,
    BAR_READ,
    BAR_READ_DATA,
    BAR_WRITE,
    BAR_RESPOND
  } bar_state_e;

  // Vector state
  logic            [          NUM_VECTORS-1:0] vector_mask;
  logic            [          NUM_VECTORS-1:0] vector_mask_next;
  logic            [          NUM_VECTORS-1:0] pending;
  logic            [          NUM_VECTORS-1:0] pending_next;
  logic            [          NUM_VECTORS-1:0] entry_written;
  logic            [          NUM_VECTORS-1:0] eligible_q;
  logic            [          NUM_VECTORS-1:0] eligible_next;
  logic            [      LOCAL_MASK_BITS-1:0] local_mask         [NUM_FUNCS];
  logic            [      LOCAL_MASK_BITS-1:0] local_mask_next    [NUM_FUNCS];

  // Events
  mbo_intr_event_t                             event_in;
  mbo_intr_event_t                             event_head;
  logic                                        event_valid;
  logic                                        event_push;
  logic            [           FN_INDEX_W-1:0] event_fn_index;
  logic            [       VECTOR_INDEX_W-1:0] event_vector;
  logic                                        event_drop;
  logic                                        event_count;
  logic                                        event_taken;
  logic                                        event_pop;
  logic            [            NUM_FUNCS-1:0] fn_stopped;
  logic            [            NUM_FUNCS-1:0] fn_resetting;
  logic                                        due_valid;
  logic            [       VECTOR_INDEX_W-1:0] due_vector;
  logic            [$clog2(EVENT_DEPTH+1)-1:0] unused_event_count;

  // Pick and message pipeline
  logic                                        scan_valid;
  logic            [                VEC_W-1:0] scan_vector;
  logic            [                 FN_W-1:0] scan_fn;
  logic            [       VECTOR_INDEX_W-1:0] scan_index;
  logic                                        scan_send;
  logic                                        scan_stopped;
  logic                                        send_allowed;
  logic                                        msg_credit;
  logic                                        msg_valid_s0;
  mbo_intr_msg_t                               msg_s0;
  logic                                        msg_valid_s1;
  mbo_intr_msg_t                               msg_s1;
  logic                                        written_s1;
  mbo_intr_entry_t                             entry_s1;
  logic                                        done_valid;
  logic            [                 FN_W-1:0] done_fn;

  // Table RAM port
  logic                                        ram_en;
  logic                                        ram_we;
  logic            [       VECTOR_INDEX_W-1:0] ram_addr;
  mbo_intr_entry_t                             ram_wdata;
  mbo_intr_entry_t                             ram_rdata;

  // Register window
  bar_state_e                                  bar_state;
  mbo_bar_req_t                                bar_req;
  logic            [       VECTOR_INDEX_W-1:0] bar_vector;
  logic            [           FN_INDEX_W-1:0] bar_fn_index;
  logic            [        ENTRY_INDEX_W-1:0] bar_entry;
  logic            [          PBA_INDEX_W-1:0] bar_pba_dword;
  logic                                        bar_entry_ok;
  logic            [           BAR_DATA_W-1:0] bar_rdata;
  logic            [           BAR_DATA_W-1:0] bar_decode_rdata;
  logic                                        bar_to_ram;
  logic                                        bar_mask_write;
  logic            [      LOCAL_MASK_BITS-1:0] bar_bits;
  logic            [      LOCAL_MASK_BITS-1:0] bar_pba_bits;
  logic                                        bar_ram_read;
  logic                                        bar_ram_write;
  mbo_intr_entry_t                             bar_entry_old;
  mbo_intr_entry_t                             bar_entry_new;
  logic            [           BAR_DATA_W-1:0] bar_old_dword;
  logic                                        bar_holds_ram;

  // verilator lint_off UNUSEDSIGNAL
  // The CQ of an event does not matter here, only its vector.
  logic                                        unused_cq;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_cq = ^cpl_intr_cqe.cq_gq;

  // Decode function state
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_state
    assign fn_stopped[f]   = ctrl_all_fn_state[f].disabling || ctrl_all_fn_state[f].resetting;
    assign fn_resetting[f] = ctrl_all_fn_state[f].resetting;
  end

  // Queue CQE events with their local vector
  // MSI-X enable is sampled as the CQE is acknowledged, not when its event leaves the queue.
  always_comb begin
    event_in.fn = cpl_intr_cqe.fn;
    event_in.vector = cpl_intr_cqe.vector;
    event_in.local_vector = cpl_intr_cqe.vector
        - VEC_W'(VEC_W'(cpl_intr_cqe.fn) * VEC_W'(QUEUES_PER_FUNC));
    event_in.ien = cpl_intr_cqe.ien && cfg_msix_en[cpl_intr_cqe.fn];
  end

  mbo_fifo #(
      .WIDTH($bits(mbo_intr_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cpl_intr_cqe_valid),
      .in_ready (intr_cpl_cqe_ready),
      .in_data  (event_in),
      .out_valid(event_valid),
      .out_ready(event_pop),
      .out_data (event_head),
      .count    (unused_event_count)
  );

  assign event_push = cpl_intr_cqe_valid && intr_cpl_cqe_ready;

  // Classify the head event
  // An event of a function with MSI-X disabled, or of a function being disabled, is dropped
  // uncounted. The others go to the coalescer, and a due vector sets its pending bit, which
  // the scan sends once the vector is unmasked.
  assign event_fn_index = FN_INDEX_W'(event_head.fn);
  assign event_drop = event_valid && (!event_head.ien || fn_stopped[event_fn_index]);
  assign event_count = event_valid && !event_drop;
  assign event_pop = event_drop || event_taken;

  mbo_intr_coalesce #(
      .NUM_FUNCS      (NUM_FUNCS),
      .QUEUES_PER_FUNC(QUEUES_PER_FUNC)
  ) u_coalesce (
      .clk                  (clk),
      .rst_n                (rst_n),
      .event_valid          (event_count),
      .event_ready          (event_taken),
      .event_in             (event_head),
      .ctrl_all_fn_state    (ctrl_all_fn_state),
      .ctrl_all_cfg_wr_valid(ctrl_all_cfg_wr_valid),
      .ctrl_all_cfg_wr      (ctrl_all_cfg_wr),
      .due_valid            (due_valid),
      .due_vector           (due_vector)
  );

  assign event_vector = due_vector;

  // Send pending vectors
  // Eligibility is a cycle old, so hold the pick of a function whose disable starts this cycle.
  assign send_allowed = msg_credit && !bar_holds_ram;
  assign scan_stopped = fn_stopped[FN_INDEX_W'(scan_fn)];
  assign scan_send = scan_valid && send_allowed && !scan_stopped;

  mbo_intr_scan #(
      .NUM_FUNCS      (NUM_FUNCS),
      .QUEUES_PER_FUNC(QUEUES_PER_FUNC)
  ) u_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .eligible   (eligible_q),
      .take       (scan_send),
      .pick_valid (scan_valid),
      .pick_vector(scan_vector),
      .pick_fn    (scan_fn)
  );

  assign scan_index = VECTOR_INDEX_W'(scan_vector);

  // Update pending and mask bits
  // A stopped function loses its pending bits, and a resetting one also returns its table
  // masks and INTMS to their reset values.
  always_comb begin
    pending_next = pending;
    if (scan_send) begin
      pending_next[scan_index] = 1'b0;
    end
    if (due_valid) begin
      pending_next[event_vector] = 1'b1;
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fn_stopped[f]) begin
        pending_next[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC] = '0;
      end
    end
  end

  always_comb begin
    vector_mask_next = vector_mask;
    if (bar_mask_write) begin
      vector_mask_next[bar_vector] = bar_req.wdata[0];
    end
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (fn_resetting[f]) begin
        vector_mask_next[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC] = '1;
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNCS; f++) begin
      local_mask_next[f] = local_mask[f];
      if (fn_resetting[f]) begin
        local_mask_next[f] = '0;
      end else if (bar_state == BAR_DECODE && bar_req.write && bar_fn_index == FN_INDEX_W'(f)) begin
        if (bar_req.addr == BAR_INTMS) begin
          local_mask_next[f] = local_mask[f] | bar_bits;
        end else if (bar_req.addr == BAR_INTMC) begin
          local_mask_next[f] = local_mask[f] & ~bar_bits;
        end
      end
    end
  end

  // Find vectors ready to send from their pending bit
  for (genvar f = 0; f < NUM_FUNCS; f++) begin : g_fn
    for (genvar l = 0; l < QUEUES_PER_FUNC; l++) begin : g_vector
      localparam int V = f * QUEUES_PER_FUNC + l;
      logic local_masked;

      if (l < LOCAL_MASKED) begin : g_local
        assign local_masked = local_mask_next[f][l];
      end else begin : g_none
        assign local_masked = 1'b0;
      end

      assign eligible_next[V] = pending_next[V] && !vector_mask_next[V] && !local_masked
          && cfg_msix_en[f] && !cfg_msix_fn_mask[f];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= '0;
      vector_mask <= '1;
      eligible_q  <= '0;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        local_mask[f] <= '0;
      end
    end else begin
      pending     <= pending_next;
      vector_mask <= vector_mask_next;
      eligible_q  <= eligible_next;
      for (int f = 0; f < NUM_FUNCS; f++) begin
        local_mask[f] <= local_mask_next[f];
      end
    end
  end

  // Read the table entry of each message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid_s0 <= 1'b0;
      msg_valid_s1 <= 1'b0;
    end else begin
      msg_valid_s0 <= scan_send;
      msg_valid_s1 <= msg_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_send) begin
      msg_s0 <= '{fn: scan_fn, vector: scan_vector};
    end
    if (msg_valid_s0) begin
      msg_s1     <= msg_s0;
      written_s1 <= entry_written[VECTOR_INDEX_W'(msg_s0.vector)];
    end
  end

  // Share the RAM between messages and the register window
  // The window waits for a cycle without a message read, and no new message is picked
  // while it waits, so the message pipeline never stalls.
  assign bar_holds_ram = (bar_state == BAR_READ) || (bar_state == BAR_WRITE);
  assign bar_ram_read  = (bar_state == BAR_READ) && !msg_valid_s0;
  assign bar_ram_write = (bar_state == BAR_WRITE) && !msg_valid_s0;
  assign ram_en        = msg_valid_s0 || bar_ram_read || bar_ram_write;
  assign ram_we        = bar_ram_write;
  assign ram_addr      = msg_valid_s0 ? VECTOR_INDEX_W'(msg_s0.vector) : bar_vector;
  assign ram_wdata     = bar_entry_new;

  mbo_ram_sp #(
      .DEPTH(NUM_VECTORS),
      .WIDTH($bits(mbo_intr_entry_t))
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign entry_s1 = written_s1 ? ram_rdata : '0;

  mbo_intr_msg u_msg (
      .clk                (clk),
      .rst_n              (rst_n),
      .reserve            (scan_send),
      .credit             (msg_credit),
      .send_valid         (msg_valid_s1),
      .send_msg           (msg_s1),
      .send_entry         (entry_s1),
      .intr_hport_aw_valid(intr_hport_aw_valid),
      .hport_intr_aw_ready(hport_intr_aw_ready),
      .intr_hport_aw      (intr_hport_aw),
      .intr_hport_w_valid (intr_hport_w_valid),
      .hport_intr_w_ready (hport_intr_w_ready),
      .intr_hport_w       (intr_hport_w),
      .hport_intr_b_valid (hport_intr_b_valid),
      .hport_intr_b       (hport_intr_b),
      .done_valid         (done_valid),
      .done_fn            (done_fn),
      .msg_err_valid      (intr_err_valid),
      .msg_err_ready      (err_intr_ready),
      .msg_err_record     (intr_err_record)
  );

  // Count events and messages per function
  mbo_fn_count #(
      .NUM_FUNCS(NUM_FUNCS),
      .COUNT_W  (FN_COUNT_W),
      .ADDS     (2),
      .SUBS     (2)
  ) u_fn_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_valid({scan_send, event_push}),
      .add_fn   ('{cpl_intr_cqe.fn, scan_fn}),
      .sub_valid({done_valid, event_pop}),
      .sub_fn   ('{event_head.fn, done_fn}),
      .fn_idle  (intr_ctrl_fn_idle)
  );

  // Accept one window access at a time
  assign intr_regs_bar_ready     = bar_state == BAR_IDLE;
  assign intr_regs_bar_rsp_valid = bar_state == BAR_RESPOND;
  assign intr_regs_bar_rdata     = bar_rdata;

  assign bar_fn_index            = FN_INDEX_W'(bar_req.fn);
  assign bar_entry               = bar_req.addr[ENTRY_SHIFT+:ENTRY_INDEX_W];
  assign bar_pba_dword           = bar_req.addr[2+:PBA_INDEX_W];
  assign bar_entry_ok            = bar_entry < ENTRY_INDEX_W'(QUEUES_PER_FUNC);

  // Expand the byte strobes of a mask write
  always_comb begin
    for (int i = 0; i < LOCAL_MASK_BITS; i++) begin
      bar_bits[i] = bar_req.wdata[i] && bar_req.wstrb[i/8] && (i < LOCAL_MASKED);
    end
  end

  // Gather one PBA dword of the function
  always_comb begin
    bar_pba_bits = '0;
    for (int f = 0; f < NUM_FUNCS; f++) begin
      if (bar_fn_index == FN_INDEX_W'(f)) begin
        for (int k = 0; k < PBA_DWORDS; k++) begin
          if (bar_pba_dword == PBA_INDEX_W'(k)) begin
            for (int i = 0; i < 32; i++) begin
              if (32 * k + i < QUEUES_PER_FUNC) begin
                bar_pba_bits[i] = pending[f*QUEUES_PER_FUNC+32*k+i];
              end
            end
          end
        end
      end
    end
  end

  // Decode the window access
  always_comb begin
    bar_decode_rdata = '0;
    bar_to_ram       = 1'b0;
    bar_mask_write   = 1'b0;
    if (bar_req.addr == BAR_INTMS || bar_req.addr == BAR_INTMC) begin
      bar_decode_rdata = local_mask[bar_fn_index];
    end else if (bar_req.addr[REGION_LSB+:2] == REGION_TABLE && bar_entry_ok) begin
      if (bar_req.addr[3:2] == DWORD_CONTROL) begin
        bar_decode_rdata = BAR_DATA_W'(vector_mask[bar_vector]);
        bar_mask_write   = (bar_state == BAR_DECODE) && bar_req.write && bar_req.wstrb[0];
      end else begin
        bar_to_ram = 1'b1;
      end
    end else if (bar_req.addr[REGION_LSB+:2] == REGION_PBA) begin
      bar_decode_rdata = bar_pba_bits;
    end
  end

  // Merge a table write into the stored entry
  assign bar_entry_old = entry_written[bar_vector] ? ram_rdata : '0;

  always_comb begin
    case (bar_req.addr[3:2])
      DWORD_ADDR_LO: bar_old_dword = bar_entry_old.addr_lo;
      DWORD_ADDR_HI: bar_old_dword = bar_entry_old.addr_hi;
      DWORD_DATA:    bar_old_dword = bar_entry_old.data;
      default:       bar_old_dword = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_state     <= BAR_IDLE;
      entry_written <= '0;
    end else begin
      case (bar_state)
        BAR_IDLE: begin
          if (regs_intr_bar_valid) begin
            bar_state <= BAR_DECODE;
          end
        end
        BAR_DECODE: begin
          bar_state <= bar_to_ram ? BAR_READ : BAR_RESPOND;
        end
        BAR_READ: begin
          if (bar_ram_read) begin
            bar_state <= BAR_READ_DATA;
          end
        end
        BAR_READ_DATA: begin
          bar_state <= bar_req.write ? BAR_WRITE : BAR_RESPOND;
        end
        BAR_WRITE: begin
          if (bar_ram_write) begin
            bar_state <= BAR_RESPOND;
            entry_written[bar_vector] <= 1'b1;
          end
        end
        default: begin
          bar_state <= BAR_IDLE;
        end
      endcase
      for (int f = 0; f < NUM_FUNCS; f++) begin
        if (fn_resetting[f]) begin
          entry_written[f*QUEUES_PER_FUNC+:QUEUES_PER_FUNC] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bar_state == BAR_IDLE && regs_intr_bar_valid) begin
      bar_req <= regs_intr_bar;
      bar_vector <= VECTOR_INDEX_W'(VEC_W'(FN_INDEX_W'(regs_intr_bar.fn))
          * VEC_W'(QUEUES_PER_FUNC) + VEC_W'(regs_intr_bar.addr[ENTRY_SHIFT+:ENTRY_INDEX_W]));
    end
    if (bar_state == BAR_DECODE) begin
      bar_rdata <= bar_decode_rdata;
    end
    if (bar_state == BAR_READ_DATA) begin
      bar_rdata     <= bar_old_dword;
      bar_entry_new <= bar_entry_old;
      for (int b = 0; b < 4; b++) begin
        if (bar_req.wstrb[b]) begin
          case (bar_req.addr[3:2])
            DWORD_ADDR_LO: bar_entry_new.addr_lo[8*b+:8] <= bar_req.wdata[8*b+:8];
            DWORD_ADDR_HI: bar_entry_new.addr_hi[8*b+:8] <= bar_req.wdata[8*b+:8];
            DWORD_DATA:    bar_entry_new.data[8*b+:8] <= bar_req.wdata[8*b+:8];
            default:       ;
          endcase
        end
      end
      bar_entry_new.addr_lo[ADDR_RO_BITS-1:0] <= '0;
    end
  end

endmodule

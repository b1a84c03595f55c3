// =============================================================================
// pk_reo_age.sv : context ages, loss timers and ready queue
// =============================================================================

module pk_reo_age
  import pk_pkg::*;
  import pk_reo_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only the loss timer fields are read here
  input  regs_cfg_t          i_cfg,
  // verilator lint_on UNUSEDSIGNAL

  output logic [STAMP_W-1:0] o_now,

  // Arrival or load, from the last context pipeline stage
  input  logic               i_arrive_valid,
  input  logic [CTX_W-1:0]   i_arrive_ctx,
  input  logic               i_arrive_in_order,
  input  logic [STAMP_W-1:0] i_arrive_stamp,
  input  logic               i_load_valid,
  // verilator lint_off UNUSEDSIGNAL
  // Context fields are full width, the flags cover the build's contexts
  input  logic [CTX_W-1:0]   i_load_ctx,
  // verilator lint_on UNUSEDSIGNAL
  input  logic               i_load_from_ready,

  // Context write-back
  input  logic               i_store_valid,
  input  logic [CTX_W-1:0]   i_store_ctx,
  input  logic               i_store_requeue,
  input  logic               i_store_held,
  input  logic [STAMP_W-1:0] i_store_oldest,

  // Turn end from the parser, and whether it left a packet open
  input  logic               i_end_valid,
  output logic               o_end_ready,
  // verilator lint_off UNUSEDSIGNAL
  // Context fields are full width, the flags cover the build's contexts
  input  logic [CTX_W-1:0]   i_end_ctx,
  // verilator lint_on UNUSEDSIGNAL
  input  logic               i_end_owned,
  input  logic               i_end_open,

  // Ready contexts
  output logic               o_ready_valid,
  output logic [CTX_W-1:0]   o_ready_ctx,
  input  logic               i_ready_pop,

  // Contexts past the loss timeout
  output logic               o_expired_valid,
  output logic [CTX_W-1:0]   o_expired_ctx,
  input  logic               i_expired_take
);

  localparam int unsigned CONTEXTS    = BUILD.reo_contexts;
  localparam int unsigned CTX_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned TIMER_W     = 17;

  // Stamps are compared modulo 2^STAMP_W, so ages must stay within half of it
  localparam logic [STAMP_W-1:0] AGE_LIMIT = STAMP_W'(1 << (STAMP_W - 1));

  // ---------------------------------------------------------------------------
  // Tick generators
  // ---------------------------------------------------------------------------

  // The configuration is registered on entry and the tick period is worked
  // out from the registers, so no counter depends on the input port. The
  // tick is at least an eighth of the timeout, which keeps the age of a
  // waiting cell well inside the stamp range at any setting.
  logic [15:0]        cfg_timeout_r;
  logic [15:0]        cfg_tick_r;
  logic [TIMER_W-1:0] tick_period;
  logic [TIMER_W-1:0] timeout_floor;
  logic [TIMER_W-1:0] tick_last_r;

  localparam int unsigned RESET_FLOOR = (32'(LOSS_TIMEOUT_RESET) >> 3) + 1;
  localparam int unsigned RESET_TICK  = (32'(LOSS_TICK_RESET) > RESET_FLOOR) ? 32'(LOSS_TICK_RESET) :
                                                                          RESET_FLOOR;

  assign timeout_floor = TIMER_W'(cfg_timeout_r >> 3) + 1'b1;
  assign tick_period   = (TIMER_W'(cfg_tick_r) > timeout_floor) ? TIMER_W'(cfg_tick_r) : timeout_floor;

  // The expiry generator repeats the stamp generator one timeout later, so a
  // stamp below its count marks a cell that has waited the whole timeout.
  logic [15:0]        timeout_seen_r;
  logic [15:0]        tick_seen_r;
  logic               restart;
  logic [TIMER_W-1:0] tick_count_r;
  logic [STAMP_W-1:0] now_r;
  logic [TIMER_W-1:0] delay_count_r;
  logic               expiry_run_r;
  logic [STAMP_W-1:0] expiry_start_r;
  logic [TIMER_W-1:0] expiry_count_r;
  logic [STAMP_W-1:0] expiry_now_r;
  logic               expiry_tick;

  assign restart     = (timeout_seen_r != cfg_timeout_r) || (tick_seen_r != cfg_tick_r);
  assign expiry_tick = expiry_run_r && (expiry_count_r == tick_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_timeout_r  <= LOSS_TIMEOUT_RESET;
      cfg_tick_r     <= LOSS_TICK_RESET;
      tick_last_r    <= TIMER_W'(RESET_TICK - 1);
      timeout_seen_r <= LOSS_TIMEOUT_RESET;
      tick_seen_r    <= LOSS_TICK_RESET;
      tick_count_r   <= '0;
      now_r          <= '0;
      delay_count_r  <= '0;
      expiry_run_r   <= 1'b0;
      expiry_start_r <= '0;
      expiry_count_r <= '0;
      expiry_now_r   <= '0;
    end else begin
      cfg_timeout_r  <= i_cfg.loss_timeout;
      cfg_tick_r     <= i_cfg.loss_tick;
      tick_last_r    <= tick_period - 1'b1;
      timeout_seen_r <= cfg_timeout_r;
      tick_seen_r    <= cfg_tick_r;

      if (restart) begin
        tick_count_r   <= '0;
        delay_count_r  <= '0;
        expiry_run_r   <= 1'b0;
        expiry_start_r <= now_r;
      end else begin
        if (tick_count_r >= tick_last_r) begin
          tick_count_r <= '0;
          now_r        <= now_r + 1'b1;
        end else begin
          tick_count_r <= tick_count_r + 1'b1;
        end

        if (!expiry_run_r) begin
          if (delay_count_r >= TIMER_W'(timeout_seen_r)) begin
            expiry_run_r   <= 1'b1;
            expiry_count_r <= '0;
            expiry_now_r   <= expiry_start_r;
          end else begin
            delay_count_r <= delay_count_r + 1'b1;
          end
        end else if (expiry_count_r >= tick_last_r) begin
          expiry_count_r <= '0;
          expiry_now_r   <= expiry_now_r + 1'b1;
        end else begin
          expiry_count_r <= expiry_count_r + 1'b1;
        end
      end
    end
  end

  assign o_now = now_r;

  // ---------------------------------------------------------------------------
  // Per-context flags
  // ---------------------------------------------------------------------------

  logic [CONTEXTS-1:0]              queued_r;
  logic [CONTEXTS-1:0]              hold_r;
  logic [CONTEXTS-1:0]              open_r;
  logic [CONTEXTS-1:0]              expired_r;
  logic [CONTEXTS-1:0][STAMP_W-1:0] oldest_r;

  logic [CTX_INDEX_W-1:0] arrive_index;
  logic [CTX_INDEX_W-1:0] load_index;
  logic [CTX_INDEX_W-1:0] store_index;
  logic [CTX_INDEX_W-1:0] end_index;
  logic                   store_late;
  logic                   push;
  logic [CTX_INDEX_W-1:0] push_index;

  assign arrive_index = i_arrive_ctx[CTX_INDEX_W-1:0];
  assign load_index   = i_load_ctx[CTX_INDEX_W-1:0];
  assign store_index  = i_store_ctx[CTX_INDEX_W-1:0];
  assign end_index    = i_end_ctx[CTX_INDEX_W-1:0];

  // A stored context whose oldest cell is already past the timeout expires
  // at once instead of waiting for its stamp to come round.
  logic [STAMP_W-1:0] store_age;

  assign store_age  = expiry_now_r - i_store_oldest;
  assign store_late = expiry_run_r && i_store_held && (store_age != '0) && (store_age < AGE_LIMIT);

  // A turn that leaves a packet open sets an open timer, so a packet whose
  // last cells are lost expires even when no cell is held for it. The
  // parser ends a turn after the walker, and the walker may already have
  // run the context's next turn. An open timer is therefore set only while
  // the context is idle, and the end of a later turn that closes the packet
  // clears one that is still only an open timer. An arrival or a load of
  // the same context in the same cycle rewrites the flags itself, so the
  // report is taken and dropped.
  //
  // Every context has one stamp write port. An arrival carries the tick of
  // the cycle before, from stage 3 of the context pipeline, and an open
  // timer takes that tick too, so the two share the value. A write-back
  // never meets an arrival, and the report waits while one is made.
  logic [STAMP_W-1:0] stamp_last_r;
  logic [STAMP_W-1:0] stamp_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_last_r <= '0;
    end else begin
      stamp_last_r <= now_r;
    end
  end

  assign stamp_value = i_store_valid ? i_store_oldest : stamp_last_r;
  assign o_end_ready = !i_store_valid;

  // Update ports. Arrivals and loads leave the same pipeline stage, so they
  // share one port. A write-back never meets an arrival, and a turn end is
  // taken only without a write-back.
  logic                   near_valid;
  logic [CTX_INDEX_W-1:0] near_index;
  logic                   end_valid;
  logic                   near_in_order;
  logic                   near_gap;
  logic                   near_dequeue;
  logic                   store_hold;
  logic                   store_expire;

  assign near_valid    = i_arrive_valid || i_load_valid;
  assign near_index    = i_arrive_valid ? arrive_index : load_index;
  assign end_valid     = i_end_valid && o_end_ready && !i_end_owned;
  assign near_in_order = i_arrive_valid && i_arrive_in_order;
  assign near_gap      = i_arrive_valid && !i_arrive_in_order;
  assign near_dequeue  = i_load_valid && i_load_from_ready;
  assign store_hold    = !i_store_requeue && i_store_held;
  assign store_expire  = !i_store_requeue && store_late;

  logic [CONTEXTS-1:0] near_hit;
  logic [CONTEXTS-1:0] store_hit;
  logic [CONTEXTS-1:0] end_hit;

  always_comb begin
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      near_hit[index]  = near_valid && (near_index == CTX_INDEX_W'(index));
      store_hit[index] = i_store_valid && (store_index == CTX_INDEX_W'(index));
      end_hit[index]   = end_valid && (end_index == CTX_INDEX_W'(index));
    end
  end

  // Each context applies the ports to its own flags. The events of one
  // context in a cycle are exclusive, except that an arrival or a load
  // wins over a turn end, and every event wins over the expiry tick.
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_flags
    logic near;
    logic store;
    logic idle;
    logic take;
    logic clear;
    logic late;
    logic expired;

    assign near    = near_hit[index];
    assign store   = store_hit[index];
    assign idle    = !queued_r[index] && (!hold_r[index] || open_r[index]);
    assign take    = end_hit[index] && !near && i_end_open && idle;
    assign clear   = end_hit[index] && !near && !i_end_open && !queued_r[index] && open_r[index];
    assign late    = expiry_tick && hold_r[index] && (oldest_r[index] == expiry_now_r);
    assign expired = expired_r[index] || late;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queued_r[index]  <= 1'b0;
        hold_r[index]    <= 1'b0;
        open_r[index]    <= 1'b0;
        expired_r[index] <= 1'b0;
      end else begin
        queued_r[index] <= (near && near_in_order) || (store && i_store_requeue) ||
                           (queued_r[index] && !(near && near_dequeue));

        // A gap that opens under an open timer restarts the timer from its
        // first cell. The open timer may belong to a turn already
        // overtaken, so its older stamp could expire the gap early.
        if (near) begin
          hold_r[index]    <= near_gap && (hold_r[index] || !queued_r[index]);
          open_r[index]    <= 1'b0;
          expired_r[index] <= near_gap && !idle && expired;
        end else if (store) begin
          hold_r[index]    <= store_hold;
          open_r[index]    <= 1'b0;
          expired_r[index] <= store_expire;
        end else if (take || clear) begin
          hold_r[index]    <= take;
          open_r[index]    <= take;
          expired_r[index] <= 1'b0;
        end else begin
          expired_r[index] <= expired;
        end
      end
    end

    // Oldest stamp, read only while the context holds a cell
    always_ff @(posedge i_clk) begin
      if ((near && near_gap && idle) || (store && !i_store_requeue) || take) begin
        oldest_r[index] <= stamp_value;
      end
    end
  end

  // The ready queue takes a context whose flag is clear. The flag is picked
  // with the port's one-hot word.
  logic queued_near;
  logic queued_store;

  assign queued_near  = |(near_hit & queued_r);
  assign queued_store = |(store_hit & queued_r);

  always_comb begin
    push       = 1'b0;
    push_index = store_index;
    if (near_in_order && !queued_near) begin
      push       = 1'b1;
      push_index = arrive_index;
    end
    if (i_store_valid && i_store_requeue && !queued_store) begin
      push       = 1'b1;
      push_index = store_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready queue
  // ---------------------------------------------------------------------------

  // Each context is queued at most once, so the queue never fills
  logic                   ready_push_ready;
  logic [CTX_INDEX_W-1:0] ready_index;
  logic [CTX_INDEX_W:0]   ready_count;

  pk_fifo_ram #(
    .WIDTH       (CTX_INDEX_W),
    .DEPTH       (CONTEXTS),
    .FORCE_MACROS(1'b1)
  ) u_ready (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (push),
    .o_ready (ready_push_ready),
    .i_data  (push_index),
    .o_valid (o_ready_valid),
    .i_ready (i_ready_pop),
    .o_data  (ready_index),
    .o_count (ready_count)
  );

  always_comb begin
    o_ready_ctx                  = '0;
    o_ready_ctx[CTX_INDEX_W-1:0] = ready_index;
  end

  // ---------------------------------------------------------------------------
  // Expired search
  // ---------------------------------------------------------------------------

  // Expired contexts are taken lowest index first, which halves the search.
  // A context expires at most once per timeout, so none waits behind more
  // than the contexts that were expired with it.
  logic                   search_valid;
  logic                   search_found;
  logic [CTX_INDEX_W-1:0] search_index;

  pk_find_next #(
    .N        (CONTEXTS),
    .PIPELINE (1)
  ) u_search (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (1'b1),
    .i_vec   (expired_r),
    .i_start ('0),
    .o_valid (search_valid),
    .o_found (search_found),
    .o_index (search_index)
  );

  // The search result is one cycle old, so the flag is checked again
  assign o_expired_valid = search_valid && search_found && expired_r[search_index];

  always_comb begin
    o_expired_ctx                  = '0;
    o_expired_ctx[CTX_INDEX_W-1:0] = search_index;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> ready_push_ready)
  else $error("pk_reo_age: ready queue overflow");

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_arrive_valid && i_arrive_in_order && i_store_valid && i_store_requeue))
  else $error("pk_reo_age: two ready pushes in one cycle");

  a_queue_matches_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(queued_r) >= int'(ready_count))
  else $error("pk_reo_age: ready queue holds a context not marked queued");

  a_arrival_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arrive_valid |-> (i_arrive_stamp == stamp_last_r))
  else $error("pk_reo_age: arrival stamp is not the tick of the cycle before");

  a_one_stamp_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_store_valid && i_arrive_valid))
  else $error("pk_reo_age: write-back and arrival in one cycle");

  a_ports_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_store_valid && i_arrive_valid) |-> (i_store_ctx != i_arrive_ctx))
  else $error("pk_reo_age: store and arrival on one context");

  a_open_has_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_r & ~hold_r) == '0)
  else $error("pk_reo_age: open timer without a hold");

  a_expired_has_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (expired_r & ~hold_r) == '0)
  else $error("pk_reo_age: expired context that holds nothing");

  a_open_end_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_valid && i_end_open && !near_hit[end_index] && !queued_r[end_index] &&
     (!hold_r[end_index] || open_r[end_index])) |=>
    (hold_r[$past(end_index)] && open_r[$past(end_index)]))
  else $error("pk_reo_age: idle context left open without a timer");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_expired_take |-> o_expired_valid)
  else $error("pk_reo_age: expired take without a candidate");
`endif

endmodule

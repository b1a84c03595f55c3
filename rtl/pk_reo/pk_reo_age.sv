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
  input  logic [CTX_W-1:0]   i_load_ctx,
  input  logic               i_load_from_ready,

  // Context write-back
  input  logic               i_store_valid,
  input  logic [CTX_W-1:0]   i_store_ctx,
  input  logic               i_store_requeue,
  input  logic               i_store_held,
  input  logic [STAMP_W-1:0] i_store_oldest,

  // Turn end from the parser, and whether it left a resume cell
  input  logic               i_end_valid,
  output logic               o_end_ready,
  input  logic [CTX_W-1:0]   i_end_ctx,
  input  logic               i_end_owned,
  input  logic               i_end_resume,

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
  logic [CONTEXTS-1:0]              resume_r;
  logic [CONTEXTS-1:0]              expired_r;
  logic [CONTEXTS-1:0][STAMP_W-1:0] oldest_r;

  logic [CTX_INDEX_W-1:0] arrive_index;
  logic [CTX_INDEX_W-1:0] load_index;
  logic [CTX_INDEX_W-1:0] store_index;
  logic [CTX_INDEX_W-1:0] end_index;
  logic                   store_late;
  logic                   end_take;
  logic                   resume_take;
  logic                   resume_clear;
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

  // The parser ends a turn after the walker, and the walker may already have
  // run the context's next turn. A resume timer is therefore set only while
  // the context is idle, and the end of a later turn without a resume cell
  // clears one that is still only a resume timer, because that turn has
  // consumed the cell. An arrival or a load of the same context in the same
  // cycle rewrites the flags itself, so the report is taken and dropped. Only
  // a write-back makes it wait, because it may be the reporting turn's own.
  assign o_end_ready  = !(i_store_valid && (i_store_ctx == i_end_ctx));
  assign end_take     = i_end_valid && o_end_ready && !i_end_owned && !queued_r[end_index] &&
                        !(i_arrive_valid && (i_arrive_ctx == i_end_ctx)) &&
                        !(i_load_valid && (i_load_ctx == i_end_ctx));
  assign resume_take  = end_take && i_end_resume && (!hold_r[end_index] || resume_r[end_index]);
  assign resume_clear = end_take && !i_end_resume && resume_r[end_index];

  always_comb begin
    push       = 1'b0;
    push_index = store_index;
    if (i_arrive_valid && i_arrive_in_order && !queued_r[arrive_index]) begin
      push       = 1'b1;
      push_index = arrive_index;
    end
    if (i_store_valid && i_store_requeue && !queued_r[store_index]) begin
      push       = 1'b1;
      push_index = store_index;
    end
  end

  // Each context decodes the update ports for itself, so a flag is read
  // where it is kept and no port reads through a multiplexer of all
  // contexts. Later updates in the list below take precedence.
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_flags
    localparam logic [CTX_INDEX_W-1:0] ID = CTX_INDEX_W'($unsigned(index));

    logic arrive_hit;
    logic load_hit;
    logic store_hit;
    logic end_hit;

    assign arrive_hit = i_arrive_valid && (arrive_index == ID);
    assign load_hit   = i_load_valid && (load_index == ID);
    assign store_hit  = i_store_valid && (store_index == ID);
    assign end_hit    = (end_index == ID);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queued_r[index]  <= 1'b0;
        hold_r[index]    <= 1'b0;
        resume_r[index]  <= 1'b0;
        expired_r[index] <= 1'b0;
      end else begin
        if (expiry_tick && hold_r[index] && (oldest_r[index] == expiry_now_r)) begin
          expired_r[index] <= 1'b1;
        end

        // A gap that opens under a resume timer restarts the timer from its
        // first cell. The resume timer may belong to a turn already
        // overtaken, so its older stamp could expire the gap early.
        if (arrive_hit) begin
          resume_r[index] <= 1'b0;
          if (i_arrive_in_order) begin
            queued_r[index]  <= 1'b1;
            hold_r[index]    <= 1'b0;
            expired_r[index] <= 1'b0;
          end else if (!queued_r[index] && (!hold_r[index] || resume_r[index])) begin
            hold_r[index]    <= 1'b1;
            expired_r[index] <= 1'b0;
          end
        end

        if (load_hit) begin
          if (i_load_from_ready) begin
            queued_r[index] <= 1'b0;
          end
          hold_r[index]    <= 1'b0;
          resume_r[index]  <= 1'b0;
          expired_r[index] <= 1'b0;
        end

        if (store_hit) begin
          resume_r[index] <= 1'b0;
          if (i_store_requeue) begin
            queued_r[index]  <= 1'b1;
            hold_r[index]    <= 1'b0;
            expired_r[index] <= 1'b0;
          end else begin
            hold_r[index]    <= i_store_held;
            expired_r[index] <= store_late;
          end
        end

        if (resume_take && end_hit) begin
          hold_r[index]    <= 1'b1;
          resume_r[index]  <= 1'b1;
          expired_r[index] <= 1'b0;
        end

        if (resume_clear && end_hit) begin
          hold_r[index]    <= 1'b0;
          resume_r[index]  <= 1'b0;
          expired_r[index] <= 1'b0;
        end
      end
    end

    // Oldest stamp, read only while the context holds a cell. An arrival,
    // a write-back and a turn end never meet on one context, so the three
    // writes are an AND-OR instead of a priority chain.
    logic oldest_arrive;
    logic oldest_store;
    logic oldest_resume;
    logic oldest_keep;

    assign oldest_arrive = arrive_hit && !i_arrive_in_order && !queued_r[index] &&
                           (!hold_r[index] || resume_r[index]);
    assign oldest_store  = store_hit && !i_store_requeue;
    assign oldest_resume = resume_take && end_hit;
    assign oldest_keep   = !(oldest_arrive || oldest_store || oldest_resume);

    always_ff @(posedge i_clk) begin
      oldest_r[index] <= ({STAMP_W{oldest_arrive}} & i_arrive_stamp) |
                         ({STAMP_W{oldest_store}} & i_store_oldest) |
                         ({STAMP_W{oldest_resume}} & now_r) |
                         ({STAMP_W{oldest_keep}} & oldest_r[index]);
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

  logic [CTX_INDEX_W-1:0] search_start_r;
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
    .i_start (search_start_r),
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_start_r <= '0;
    end else if (i_expired_take) begin
      search_start_r <= search_index + 1'b1;
    end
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

  a_ports_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_store_valid && i_arrive_valid) |-> (i_store_ctx != i_arrive_ctx))
  else $error("pk_reo_age: store and arrival on one context");

  a_resume_has_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (resume_r & ~hold_r) == '0)
  else $error("pk_reo_age: resume timer without a hold");

  a_expired_has_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (expired_r & ~hold_r) == '0)
  else $error("pk_reo_age: expired context that holds nothing");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_expired_take |-> o_expired_valid)
  else $error("pk_reo_age: expired take without a candidate");
`endif

endmodule

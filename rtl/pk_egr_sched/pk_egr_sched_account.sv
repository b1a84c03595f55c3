// =============================================================================
// pk_egr_sched_account.sv : outstanding credit per source VOQ and port charge
// =============================================================================

module pk_egr_sched_account
  import pk_pkg::*;
#(
  parameter  build_t      BUILD = BUILD_DEFAULT,
  localparam int unsigned SRC_W = $clog2(BUILD.devices),
  localparam int unsigned KEY_W = PORT_W + TC_W + SRC_W,
  localparam int unsigned EXP_W = OCC_W + 3
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  regs_cfg_t                                      i_cfg,
  input  logic                                           i_arrival_valid,
  input  egr_arrival_t                                   i_arrival,
  input  logic                                           i_issue_slot,
  input  logic                                           i_issue_valid,
  input  logic         [           KEY_W-1:0]            i_issue_key,
  input  logic                                           i_issue_right,
  output logic                                           o_issue_done,
  output logic                                           o_issue_ok,
  output logic         [  CREDIT_COUNT_W-1:0]            o_issue_count,
  input  logic                                           i_return_valid,
  output logic                                           o_return_ready,
  input  logic         [           KEY_W-1:0]            i_return_key,
  input  logic         [                31:0]            i_return_bytes,
  input  logic                                           i_settle_valid,
  output logic                                           o_settle_ready,
  input  logic         [           KEY_W-1:0]            i_settle_key,
  input  logic         [  CREDIT_COUNT_W-1:0]            i_settle_count,
  input  logic         [                31:0]            i_settle_balance,
  input  logic                                           i_reset_valid,
  output logic                                           o_reset_ready,
  input  logic         [           KEY_W-1:0]            i_reset_key,
  input  logic         [   BUILD.devices-1:0]            i_block,
  input  logic                                           i_probe_round,
  input  logic                                           i_probe_enable,
  input  logic                                           i_probe_ready,
  output logic                                           o_probe_valid,
  output logic         [           KEY_W-1:0]            o_probe_key,
  output logic         [  CREDIT_COUNT_W-1:0]            o_probe_count,
  output logic                                           o_init_done,
  output logic         [       EGR_PORTS-1:0][EXP_W-1:0] o_exposure,
  output logic         [           EXP_W-1:0]            o_total,
  output logic                                           o_settled,
  output logic                                           o_settle_stale,
  output logic         [                22:0]            o_settled_bytes
);

  // A source VOQ v is charged F(v) = K x O(v) + 9,216 bytes while its
  // outstanding credit O(v) is positive and its overdraft flag is set, and
  // max(K x O(v), 2,048) while O(v) is positive and the flag is clear, where
  // K is the page factor. A credit issued with the overdraft right sets the
  // flag, and an operation that finds or leaves O(v) at or below zero clears
  // it, because the source then has no positive balance to overdraw from
  // until a newer credit decides the right again. The state is split by
  // writer. The arrival side owns the cost that arrived
  // (A) and the charge the arrivals took from the port (P). The operation side owns issued credit less returns,
  // settles and write-offs (I), the charge base and the credit count, so
  // O = I - A. An arrival lowers the port charge by the buffer bytes it
  // takes, but by no more than K times its cost, and every operation sets
  // the VOQ's charge to F of its outstanding. So the charge a VOQ still
  // holds is never below F of its outstanding.
  localparam int unsigned VOQS = 1 << KEY_W;
  localparam int unsigned CAPACITY = BUILD.egr_pages * PAGE_BYTES;
  localparam int unsigned HOLDERS = 1 << $clog2((CAPACITY + CREDIT_BYTES - 1) / CREDIT_BYTES);
  localparam int unsigned QUEUE_DEPTH = 2 * HOLDERS;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OUT_W = OCC_W + 2;
  localparam int unsigned CNT_W = CREDIT_COUNT_W;
  localparam int unsigned SCALED_W = OUT_W + 8;
  localparam int unsigned STAGES = 8;
  localparam int unsigned LAST_PKT_BYTES = MAX_PKT_BYTES;

  localparam logic [OUT_W-1:0] CREDIT = OUT_W'(CREDIT_BYTES);

  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_ISSUE  = 3'd1,
    OP_RETURN = 3'd2,
    OP_SWEEP  = 3'd3,
    OP_RESET  = 3'd4,
    OP_SETTLE = 3'd5
  } op_e;

  // Operation side RAM word
  typedef struct packed {
    logic [OUT_W-1:0] issued;
    logic [OUT_W-1:0] base;
    logic [CNT_W-1:0] count;
    logic             overdraft;
  } ops_word_t;

  // Arrival side RAM word
  typedef struct packed {
    logic [OUT_W-1:0] cost;
    logic [OUT_W-1:0] taken;
  } arr_word_t;

  // One operation as it passes the stages
  typedef struct packed {
    logic                      valid;
    op_e                       op;
    logic                      cancel;
    logic                      bypass;
    logic [KEY_W-1:0]          key;
    logic [OUT_W-1:0]          amount;
    logic [CNT_W-1:0]          settle_count;
    logic                      round;
    ops_word_t                 word;
    logic [OUT_W-1:0]          arrived;
    logic [OUT_W-1:0]          taken;
    logic [OUT_W-1:0]          outstanding;
    logic [OUT_W-1:0]          held;
    logic [CNT_W-1:0]          owed;
    logic [OUT_W:0]            candidate;
    logic                      keep;
    logic [OUT_W-1:0]          new_outstanding;
    logic                      stale;
    logic [OUT_W-1:0]          retired;
    logic [SCALED_W-1:0]       scaled;
    logic                      positive;
    logic                      right;
    logic                      overdraft;
    logic [OUT_W-1:0]          charge;
    logic [EXP_W-1:0]          delta;
    logic                      queue_new;
    logic                      probe;
  } op_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // K = 2^a + 2^b with a and b from -3 to 4, worked in eighths of a byte
  logic [2:0] shift_a_r;
  logic [2:0] shift_b_r;
  logic       second_r;
  logic [7:0] overhead_r;

  always_ff @(posedge i_clk) begin
    shift_a_r  <= i_cfg.page_factor[2:0] + 3'd3;
    shift_b_r  <= i_cfg.page_factor[6:4] + 3'd3;
    second_r   <= i_cfg.page_factor[8];
    overhead_r <= i_cfg.pkt_overhead;
  end

  // ---------------------------------------------------------------------------
  // Clearing walk after reset
  // ---------------------------------------------------------------------------

  logic             init_r;
  logic [KEY_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == KEY_W'(VOQS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_r;

  // ---------------------------------------------------------------------------
  // Arrival pipeline
  // ---------------------------------------------------------------------------

  logic                a0_valid_r;
  logic [   KEY_W-1:0] a0_key_r;
  logic [   OUT_W-1:0] a0_cost_r;
  logic [   OUT_W-1:0] a0_pages_bytes_r;
  logic                a1_valid_r;
  logic [   KEY_W-1:0] a1_key_r;
  logic [   OUT_W-1:0] a1_cost_r;
  logic [   OUT_W-1:0] a1_pages_bytes_r;
  logic [SCALED_W-1:0] a1_scaled_r;
  logic                a2_valid_r;
  logic [   KEY_W-1:0] a2_key_r;
  logic [   OUT_W-1:0] a2_cost_r;
  logic [   OUT_W-1:0] a2_pages_bytes_r;
  logic [   OUT_W-1:0] a2_limit_r;
  logic                a3_valid_r;
  logic [   KEY_W-1:0] a3_key_r;
  logic [   OUT_W-1:0] a3_cost_r;
  logic [   OUT_W-1:0] a3_take_r;
  logic                a4_valid_r;
  logic                a4_hit1_r;
  logic                a4_hit2_r;
  logic [   KEY_W-1:0] a4_key_r;
  logic [   OUT_W-1:0] a4_cost_r;
  logic [   OUT_W-1:0] a4_take_r;
  logic [   OUT_W-1:0] a0_cost;
  arr_word_t           arr_rd_data;
  arr_word_t           arr_copy_data;
  arr_word_t           arr_view;
  arr_word_t           arr_new;
  logic                arr_wr_en;
  logic [   KEY_W-1:0] arr_wr_addr;
  arr_word_t           arr_wr_data;

  // Commits of the last two cycles, which a read issued two cycles ago missed
  logic                hist1_valid_r;
  logic [   KEY_W-1:0] hist1_key_r;
  arr_word_t           hist1_word_r;
  arr_word_t           hist2_word_r;

  // Scaled by K in eighths of a byte
  function automatic logic [SCALED_W-1:0] scale(input logic [OUT_W-1:0] value,
                                                 input logic [2:0] shift_a, input logic [2:0] shift_b,
                                                 input logic second);
    logic [SCALED_W-1:0] first_term;
    logic [SCALED_W-1:0] second_term;
    first_term  = SCALED_W'(value) << shift_a;
    second_term = second ? (SCALED_W'(value) << shift_b) : '0;
    return first_term + second_term;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a0_valid_r <= 1'b0;
      a1_valid_r <= 1'b0;
      a2_valid_r <= 1'b0;
      a3_valid_r <= 1'b0;
      a4_valid_r <= 1'b0;
    end else begin
      a0_valid_r <= i_arrival_valid && !init_r &&
                    ({1'b0, i_arrival.src_dev} < (DEV_W + 1)'(BUILD.devices));
      a1_valid_r <= a0_valid_r;
      a2_valid_r <= a1_valid_r;
      a3_valid_r <= a2_valid_r;
      a4_valid_r <= a3_valid_r;
    end
  end

  // A packet of L bytes costs L plus the overhead and takes ceil(L / 256)
  // pages. The charge it moves to the buffer is its pages, at most K times
  // its cost. The table is read in A2 and written in A4.
  assign a0_cost = OUT_W'(i_arrival.length) + OUT_W'(overhead_r);

  always_ff @(posedge i_clk) begin
    a0_key_r         <= {i_arrival.port, i_arrival.tc, i_arrival.src_dev[SRC_W-1:0]};
    a0_cost_r        <= a0_cost;
    a0_pages_bytes_r <= (OUT_W'(i_arrival.length) + OUT_W'(PAGE_BYTES - 1)) &
                        ~OUT_W'(PAGE_BYTES - 1);
    a1_key_r         <= a0_key_r;
    a1_cost_r        <= a0_cost_r;
    a1_pages_bytes_r <= a0_pages_bytes_r;
    a1_scaled_r      <= scale(a0_cost_r, shift_a_r, shift_b_r, second_r);
    a2_key_r         <= a1_key_r;
    a2_cost_r        <= a1_cost_r;
    a2_pages_bytes_r <= a1_pages_bytes_r;
    a2_limit_r       <= OUT_W'((a1_scaled_r + SCALED_W'(3'd7)) >> 3);
    a3_key_r         <= a2_key_r;
    a3_cost_r        <= a2_cost_r;
    a3_take_r        <= (a2_pages_bytes_r < a2_limit_r) ? a2_pages_bytes_r : a2_limit_r;
    a4_key_r         <= a3_key_r;
    a4_hit1_r        <= a4_valid_r && (a4_key_r == a3_key_r);
    a4_hit2_r        <= hist1_valid_r && (hist1_key_r == a3_key_r);
    a4_cost_r        <= a3_cost_r;
    a4_take_r        <= a3_take_r;
  end

  // The key comparisons of the forwarding are made a cycle ahead
  always_comb begin
    arr_view = arr_rd_data;
    if (a4_hit1_r) begin
      arr_view = hist1_word_r;
    end else if (a4_hit2_r) begin
      arr_view = hist2_word_r;
    end
    arr_new.cost  = arr_view.cost + a4_cost_r;
    arr_new.taken = arr_view.taken + a4_take_r;
  end

  assign arr_wr_en   = init_r || a4_valid_r;
  assign arr_wr_addr = init_r ? init_addr_r : a4_key_r;
  assign arr_wr_data = init_r ? '0 : arr_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist1_valid_r <= 1'b0;
    end else begin
      hist1_valid_r <= a4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hist1_key_r  <= a4_key_r;
    hist1_word_r <= arr_new;
    hist2_word_r <= hist1_word_r;
  end

  // The arrival side's own table. The copy that the operations read is
  // written with it.
  // The words of the three VOQ tables are taken exactly two cycles after
  // their reads
  pk_egr_sched_table #(
    .WIDTH($bits(arr_word_t)),
    .DEPTH(VOQS)
  ) u_arrived_ram (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_wr_en  (arr_wr_en),
    .i_wr_addr(arr_wr_addr),
    .i_wr_data(arr_wr_data),
    .i_rd_en  (a2_valid_r),
    .i_rd_addr(a2_key_r),
    .o_rd_data(arr_rd_data)
  );


  // ---------------------------------------------------------------------------
  // Holder queue
  // ---------------------------------------------------------------------------

  // Every VOQ whose charge is not zero is in this queue, once or, after a
  // peer reset, twice. A sweep takes the head, sets the charge to that of
  // the outstanding and puts the VOQ back while it is still charged. It
  // also sends the VOQ's probe once per probe round.
  logic                   queue_push;
  logic [      KEY_W:0]   queue_push_data;
  logic                   queue_push_ready;
  logic                   queue_head_valid;
  logic [      KEY_W:0]   queue_head;
  logic                   queue_pop;
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic [QUEUE_CNT_W-1:0] held_r;

  pk_fifo_ram #(
    .WIDTH       (KEY_W + 1),
    .DEPTH       (QUEUE_DEPTH),
    .FORCE_MACROS(1'b1)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(queue_push),
    .o_ready(queue_push_ready),
    .i_data (queue_push_data),
    .o_valid(queue_head_valid),
    .i_ready(queue_pop),
    .o_data (queue_head),
    .o_count(queue_count)
  );

  // ---------------------------------------------------------------------------
  // Operation entry
  // ---------------------------------------------------------------------------

  op_t                commit;
  logic               commit_live;
  logic               commit_joins;
  logic               commit_requeue;
  logic               commit_leaves;
  logic               probe_sent;

  op_t                st_r         [1:STAGES];
  op_t                st_nxt       [1:STAGES];
  op_t                entry;
  logic               ops_rd_en;
  logic               conflict_issue;
  logic               issue_bypass;
  logic [STAGES-1:1]  kill_sweep;
  logic               conflict_reset;
  logic               conflict_return;
  logic               conflict_settle;
  logic               conflict_sweep;
  logic               take_reset;
  logic               take_message;
  logic               take_return;
  logic               take_settle;
  logic               take_sweep;
  logic               prefer_sweep_r;
  logic [OUT_W-1:0]   settle_amount;

  function automatic logic in_flight(input op_t stage[1:STAGES], input logic [KEY_W-1:0] key);
    logic hit;
    hit = 1'b0;
    for (int unsigned index = 1; index <= STAGES; index++) begin
      if (stage[index].valid && (stage[index].key == key)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // No two operations on one VOQ are in flight, so each reads a word that no
  // earlier operation will still write. A credit has a fixed slot: it kills
  // a sweep of its VOQ, which puts the VOQ back unchanged, and is cancelled
  // by any other operation of its VOQ. A sweep already in the commit stage is
  // not killed, so that the commit does not wait for the source search. It
  // commits first, and the credit takes its word in place of the RAM read.
  always_comb begin
    conflict_issue = 1'b0;
    issue_bypass   = 1'b0;
    kill_sweep     = '0;
    for (int unsigned index = 1; index <= STAGES; index++) begin
      if (st_r[index].valid && (st_r[index].key == i_issue_key)) begin
        if (st_r[index].op != OP_SWEEP) begin
          conflict_issue = 1'b1;
        end else if (index < STAGES) begin
          kill_sweep[index] = i_issue_valid;
        end else begin
          issue_bypass = !st_r[index].cancel;
        end
      end
    end
  end

  assign conflict_reset  = in_flight(st_r, i_reset_key);
  assign conflict_return = in_flight(st_r, i_return_key);
  assign conflict_settle = in_flight(st_r, i_settle_key);
  assign conflict_sweep  = in_flight(st_r, queue_head[KEY_W-1:0]);

  // A decision holds its slot whether or not its source search finds a
  // source, so the table read enables do not wait for the search. Resets
  // go first in the other cycles, then returns and settles in turn with
  // sweeps, so that a sweep gets at least one cycle in four whatever the
  // load.
  // A negative return can make a VOQ's outstanding positive, and so add a
  // holder without the queue check that an issue has at commit. It enters
  // only while the queue keeps room for every operation ahead of it.
  logic return_room_r;
  logic return_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_room_r <= 1'b0;
    end else begin
      return_room_r <= ((QUEUE_CNT_W + 1)'(held_r) + (QUEUE_CNT_W + 1)'(STAGES + 2)) <=
                       (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);
    end
  end

  assign return_ok = i_return_valid && !conflict_return && (!i_return_bytes[31] || return_room_r);

  always_comb begin
    logic message_ok;
    logic sweep_ok;
    message_ok   = return_ok || (i_settle_valid && !conflict_settle);
    sweep_ok     = queue_head_valid && !conflict_sweep;
    take_reset   = !init_r && !i_issue_slot && i_reset_valid && !conflict_reset;
    take_message = !init_r && !i_issue_slot && !take_reset && message_ok &&
                   !(sweep_ok && prefer_sweep_r);
    take_return  = take_message && return_ok;
    take_settle  = take_message && !take_return;
    take_sweep   = !init_r && !i_issue_slot && !take_reset && !take_message && sweep_ok;
  end

  assign o_reset_ready  = take_reset;
  assign o_return_ready = take_return;
  assign o_settle_ready = take_settle;
  assign queue_pop      = take_sweep;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_sweep_r <= 1'b0;
    end else if (take_message) begin
      prefer_sweep_r <= 1'b1;
    end else if (take_sweep) begin
      prefer_sweep_r <= 1'b0;
    end
  end

  always_comb begin
    entry = '0;
    if (i_issue_slot) begin
      entry.valid  = i_issue_valid;
      entry.op     = OP_ISSUE;
      entry.key    = i_issue_key;
      entry.cancel = conflict_issue || init_r;
      entry.bypass = issue_bypass;
      entry.amount = CREDIT;
    end else if (take_reset) begin
      entry.valid = 1'b1;
      entry.op    = OP_RESET;
      entry.key   = i_reset_key;
    end else if (take_return) begin
      entry.valid  = 1'b1;
      entry.op     = OP_RETURN;
      entry.key    = i_return_key;
      entry.amount = OUT_W'(i_return_bytes);
    end else if (take_settle) begin
      entry.valid        = 1'b1;
      entry.op           = OP_SETTLE;
      entry.key          = i_settle_key;
      entry.amount       = settle_amount;
      entry.settle_count = i_settle_count;
    end else if (take_sweep) begin
      entry.valid = 1'b1;
      entry.op    = OP_SWEEP;
      entry.key   = queue_head[KEY_W-1:0];
      entry.round = queue_head[KEY_W];
    end
  end

  assign ops_rd_en = i_issue_slot || take_reset || take_message || take_sweep;

  // A balance beyond the outstanding's range is clamped toward zero's far
  // side, which only raises the bound a settle proves
  always_comb begin
    if (!i_settle_balance[31] && (i_settle_balance[30:OUT_W-1] != '0)) begin
      settle_amount = {1'b0, {(OUT_W - 1) {1'b1}}};
    end else if (i_settle_balance[31] && (i_settle_balance[30:OUT_W-1] != '1)) begin
      settle_amount = {1'b1, {(OUT_W - 1) {1'b0}}};
    end else begin
      settle_amount = i_settle_balance[OUT_W-1:0];
    end
  end

  pk_egr_sched_table #(
    .WIDTH($bits(arr_word_t)),
    .DEPTH(VOQS)
  ) u_arrived_copy_ram (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_wr_en  (arr_wr_en),
    .i_wr_addr(arr_wr_addr),
    .i_wr_data(arr_wr_data),
    .i_rd_en  (ops_rd_en),
    .i_rd_addr(entry.key),
    .o_rd_data(arr_copy_data)
  );

  // ---------------------------------------------------------------------------
  // Operation side table
  // ---------------------------------------------------------------------------

  ops_word_t        ops_rd_data;
  logic             ops_wr_en;
  logic [KEY_W-1:0] ops_wr_addr;
  ops_word_t        ops_wr_data;

  pk_egr_sched_table #(
    .WIDTH($bits(ops_word_t)),
    .DEPTH(VOQS)
  ) u_issued_ram (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_wr_en  (ops_wr_en),
    .i_wr_addr(ops_wr_addr),
    .i_wr_data(ops_wr_data),
    .i_rd_en  (ops_rd_en),
    .i_rd_addr(entry.key),
    .o_rd_data(ops_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Operation stages
  // ---------------------------------------------------------------------------

  // Stage 2 takes both words, with the arrivals of the two cycles its read
  // missed, so the operation sees every arrival committed before it. Later
  // arrivals count after the operation: they lower the charge that the
  // operation sets. Stage 3 forms the outstanding and the charge the VOQ
  // holds, stage 4 the new outstanding, stages 5 and 6 its charge, stage 7
  // the change of the port charge, and stage 8 commits.
  arr_word_t arrived_view;
  logic      e2_hit1_r;
  logic      e2_hit2_r;

  // Word of the last commit, for a credit that met it
  ops_word_t bypass_word_r;

  always_ff @(posedge i_clk) begin
    bypass_word_r <= commit.word;
  end

  always_ff @(posedge i_clk) begin
    e2_hit1_r <= a4_valid_r && (a4_key_r == st_r[1].key);
    e2_hit2_r <= hist1_valid_r && (hist1_key_r == st_r[1].key);
  end

  always_comb begin
    arrived_view = arr_copy_data;
    if (e2_hit1_r) begin
      arrived_view = hist1_word_r;
    end else if (e2_hit2_r) begin
      arrived_view = hist2_word_r;
    end
  end

  always_comb begin
    logic [  CNT_W-1:0] owed;
    logic [    OUT_W:0] bound;
    logic [OUT_W+1:0]   margin;

    for (int unsigned index = 1; index <= STAGES; index++) begin
      st_nxt[index] = '0;
    end

    // Entry
    st_nxt[1]                 = entry;

    st_nxt[2]                 = st_r[1];
    st_nxt[2].cancel          = st_r[1].cancel || kill_sweep[1];
    st_nxt[2].word            = bypass_word_r;

    // Words
    st_nxt[3]                 = st_r[2];
    st_nxt[3].cancel          = st_r[2].cancel || kill_sweep[2];
    st_nxt[3].word            = st_r[2].bypass ? st_r[2].word : ops_rd_data;
    st_nxt[3].arrived         = arrived_view.cost;
    st_nxt[3].taken           = arrived_view.taken;
    st_nxt[3].right           = (st_r[2].op == OP_ISSUE) && i_issue_right;

    // Outstanding and the charge held now
    st_nxt[4]                 = st_r[3];
    st_nxt[4].cancel          = st_r[3].cancel || kill_sweep[3];
    st_nxt[4].outstanding     = st_r[3].word.issued - st_r[3].arrived;
    st_nxt[4].held            = st_r[3].word.base - st_r[3].taken;
    st_nxt[4].owed            = st_r[3].word.count - st_r[3].settle_count;

    // New outstanding, or the bound a settle proves. The bound is compared
    // with the outstanding in one three-operand sum, so that the next stage
    // scales only the value it keeps.
    owed                      = st_r[4].owed;
    bound                     = {st_r[4].amount[OUT_W-1], st_r[4].amount} +
                                (OUT_W + 1)'({owed[CNT_W-2:0], 11'd0});
    margin                    = {{2{st_r[4].amount[OUT_W-1]}}, st_r[4].amount} +
                                (OUT_W + 2)'({owed[CNT_W-2:0], 11'd0}) -
                                {{2{st_r[4].outstanding[OUT_W-1]}}, st_r[4].outstanding};
    st_nxt[5]                 = st_r[4];
    st_nxt[5].cancel          = st_r[4].cancel || kill_sweep[4];
    st_nxt[5].stale           = (st_r[4].op == OP_SETTLE) && owed[CNT_W-1];
    st_nxt[5].overdraft       = st_r[4].right || ((st_r[4].op == OP_RETURN) && st_r[4].amount[OUT_W-1]) ||
                                (st_r[4].word.overdraft && !st_r[4].outstanding[OUT_W-1] &&
                                 (st_r[4].outstanding != '0));
    st_nxt[5].keep            = (st_r[4].op == OP_SETTLE) && (owed[CNT_W-1] || !margin[OUT_W+1]);
    case (st_r[4].op)
      OP_ISSUE:  st_nxt[5].candidate = {st_r[4].outstanding[OUT_W-1], st_r[4].outstanding} + CREDIT;
      OP_RETURN: st_nxt[5].candidate = {st_r[4].outstanding[OUT_W-1], st_r[4].outstanding} -
                                       {st_r[4].amount[OUT_W-1], st_r[4].amount};
      OP_SETTLE: st_nxt[5].candidate = bound;
      OP_RESET:  st_nxt[5].candidate = '0;
      OP_SWEEP,
      OP_NONE:   st_nxt[5].candidate = {st_r[4].outstanding[OUT_W-1], st_r[4].outstanding};
      default:   st_nxt[5].candidate = {st_r[4].outstanding[OUT_W-1], st_r[4].outstanding};
    endcase

    // A settle only lowers the outstanding
    st_nxt[6]                 = st_r[5];
    st_nxt[6].cancel          = st_r[5].cancel || kill_sweep[5];
    st_nxt[6].new_outstanding = st_r[5].keep ? st_r[5].outstanding : st_r[5].candidate[OUT_W-1:0];
    st_nxt[6].scaled          = scale(st_nxt[6].new_outstanding, shift_a_r, shift_b_r, second_r);
    st_nxt[6].positive = !st_nxt[6].new_outstanding[OUT_W-1] && (st_nxt[6].new_outstanding != '0);

    // Charge, rounded up to whole bytes
    st_nxt[7]                 = st_r[6];
    st_nxt[7].cancel          = st_r[6].cancel || kill_sweep[6];
    st_nxt[7].retired         = st_r[6].outstanding - st_r[6].new_outstanding;
    if (!st_r[6].positive) begin
      st_nxt[7].charge = '0;
    end else if (st_r[6].overdraft) begin
      st_nxt[7].charge = OUT_W'((st_r[6].scaled + SCALED_W'(8 * LAST_PKT_BYTES + 7)) >> 3);
    end else if ((st_r[6].scaled >> $clog2(8 * CREDIT_BYTES)) == '0) begin
      // K x O within a credit, so the floor applies. The test of the high
      // bits runs beside the adder.
      st_nxt[7].charge = CREDIT;
    end else begin
      st_nxt[7].charge = OUT_W'((st_r[6].scaled + SCALED_W'(3'd7)) >> 3);
    end
    st_nxt[7].word.overdraft  = st_r[6].overdraft && st_r[6].positive;
    st_nxt[7].word.issued     = st_r[6].new_outstanding + st_r[6].arrived;
    if (st_r[6].op == OP_ISSUE) begin
      st_nxt[7].word.count = st_r[6].word.count + 1'b1;
    end else if (st_r[6].op == OP_RESET) begin
      st_nxt[7].word.count = '0;
    end

    // Change of the port charge. A VOQ that was not charged joins the queue,
    // and a credit fails when the queue has no room for it.
    st_nxt[8]                 = st_r[7];
    st_nxt[8].cancel          = st_r[7].cancel || kill_sweep[7] ||
                                ((st_r[7].op == OP_ISSUE) && i_block[st_r[7].key[SRC_W-1:0]]);
    st_nxt[8].delta           = EXP_W'(st_r[7].charge) -
                                {{(EXP_W - OUT_W) {st_r[7].held[OUT_W-1]}}, st_r[7].held};
    st_nxt[8].word.base       = st_r[7].charge + st_r[7].taken;
    st_nxt[8].queue_new       = (st_r[7].charge != '0) && (st_r[7].op != OP_SWEEP) &&
                                (st_r[7].held[OUT_W-1] || (st_r[7].held == '0));
    st_nxt[8].probe           = (st_r[7].op == OP_SWEEP) && i_probe_enable &&
                                st_r[7].positive && (st_r[7].round != i_probe_round);
    if ((st_r[7].op == OP_ISSUE) && st_nxt[8].queue_new &&
        ((held_r + QUEUE_CNT_W'(commit_joins)) >= QUEUE_CNT_W'(QUEUE_DEPTH))) begin
      st_nxt[8].cancel = 1'b1;
    end
  end

  // Stage contents need no reset, their valid flags do
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 1; index <= STAGES; index++) begin
      st_r[index] <= st_nxt[index];
      if (!i_rst_n) begin
        st_r[index].valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  assign commit         = st_r[STAGES];
  assign commit_live    = commit.valid && !commit.cancel && !commit.stale;
  assign commit_joins   = commit_live && commit.queue_new;
  assign probe_sent     = commit_live && commit.probe && i_probe_ready;

  // A killed sweep puts its VOQ back unchanged, a live one while the VOQ is
  // still charged
  assign commit_requeue = commit.valid && (commit.op == OP_SWEEP) &&
                          (!commit_live || (commit.charge != '0));
  assign commit_leaves  = commit.valid && (commit.op == OP_SWEEP) && !commit_requeue;

  assign queue_push      = commit_joins || commit_requeue;
  assign queue_push_data = {((probe_sent || commit_joins) ? i_probe_round : commit.round), commit.key};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + QUEUE_CNT_W'(commit_joins) - QUEUE_CNT_W'(commit_leaves);
    end
  end

  assign ops_wr_en   = init_r || commit_live;
  assign ops_wr_addr = init_r ? init_addr_r : commit.key;
  assign ops_wr_data = init_r ? '0 : commit.word;

  assign o_issue_done  = commit.valid && (commit.op == OP_ISSUE);
  assign o_issue_ok    = commit_live;
  assign o_issue_count = commit.word.count;

  assign o_probe_valid = probe_sent;
  assign o_probe_key   = commit.key;
  assign o_probe_count = commit.word.count;

  // ---------------------------------------------------------------------------
  // Port charge
  // ---------------------------------------------------------------------------

  // Both changes are registered first, with their sum when they name the
  // same port, so the counters follow the tables one cycle later. The ports
  // are registered decoded, and the same one-hot words select the counters
  // that the adders read, through an AND-OR that costs about a third of a
  // binary multiplexer.
  logic [EGR_PORTS-1:0][EXP_W-1:0] expo_r;
  logic [    EXP_W-1:0]            total_r;
  logic [EGR_PORTS-1:0]            arr_delta_ports_r;
  logic [    EXP_W-1:0]            arr_delta_r;
  logic [EGR_PORTS-1:0]            op_delta_ports_r;
  logic [    EXP_W-1:0]            op_delta_r;
  logic [    EXP_W-1:0]            total_delta_r;
  logic [    EXP_W-1:0]            arr_take;
  logic [    EXP_W-1:0]            op_delta;
  logic                            same_port;
  logic [    EXP_W-1:0]            arr_expo;
  logic [    EXP_W-1:0]            op_expo;

  assign arr_take  = a4_valid_r ? EXP_W'(a4_take_r) : '0;
  assign op_delta  = commit_live ? commit.delta : '0;
  assign same_port = a4_key_r[KEY_W-1-:PORT_W] == commit.key[KEY_W-1-:PORT_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_delta_ports_r <= '0;
      op_delta_ports_r  <= '0;
      total_delta_r     <= '0;
    end else begin
      arr_delta_ports_r <= (a4_valid_r && !(commit_live && same_port)) ?
                           (EGR_PORTS'(1) << a4_key_r[KEY_W-1-:PORT_W]) : '0;
      op_delta_ports_r  <= commit_live ? (EGR_PORTS'(1) << commit.key[KEY_W-1-:PORT_W]) : '0;
      total_delta_r     <= op_delta - arr_take;
    end
  end

  always_ff @(posedge i_clk) begin
    arr_delta_r <= arr_take;
    op_delta_r  <= (a4_valid_r && same_port) ? (op_delta - arr_take) : op_delta;
  end

  always_comb begin
    arr_expo = '0;
    op_expo  = '0;
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      arr_expo = arr_expo | (expo_r[port] & {EXP_W{arr_delta_ports_r[port]}});
      op_expo  = op_expo | (expo_r[port] & {EXP_W{op_delta_ports_r[port]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expo_r  <= '0;
      total_r <= '0;
    end else begin
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        if (op_delta_ports_r[port]) begin
          expo_r[port] <= op_expo + op_delta_r;
        end else if (arr_delta_ports_r[port]) begin
          expo_r[port] <= arr_expo - arr_delta_r;
        end
      end
      total_r <= total_r + total_delta_r;
    end
  end

  assign o_exposure = expo_r;
  assign o_total    = total_r;

  // ---------------------------------------------------------------------------
  // Settled credit
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_settled       <= 1'b0;
      o_settle_stale  <= 1'b0;
      o_settled_bytes <= '0;
    end else begin
      o_settled       <= commit_live && (commit.op == OP_SETTLE) && (commit.retired != '0);
      o_settle_stale  <= commit.valid && (commit.op == OP_SETTLE) && commit.stale;
      o_settled_bytes <= (commit_live && (commit.op == OP_SETTLE)) ? 23'(commit.retired) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Totals of the credit invariant, for checks only: issued equals consumed
  // plus returned plus settled plus written off (peer resets) plus the
  // outstanding of every VOQ
  logic [31:0] issued_bytes_r;
  logic [31:0] consumed_bytes_r;
  logic [31:0] returned_bytes_r;
  logic [31:0] settled_bytes_r;
  logic [31:0] written_off_r;
  logic [31:0] outstanding_r;
  logic [31:0] cancelled_issues_r;
  logic [31:0] negative_held_r;
  logic [31:0] probes_r;

  function automatic logic [31:0] widen(input logic [OUT_W-1:0] value);
    return {{(32 - OUT_W) {value[OUT_W-1]}}, value};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init_r) begin
      issued_bytes_r     <= '0;
      consumed_bytes_r   <= '0;
      returned_bytes_r   <= '0;
      settled_bytes_r    <= '0;
      written_off_r      <= '0;
      outstanding_r      <= '0;
      cancelled_issues_r <= '0;
      negative_held_r    <= '0;
      probes_r           <= '0;
    end else begin
      outstanding_r <= outstanding_r - (a4_valid_r ? 32'(a4_cost_r) : '0) +
                       (commit_live ? (widen(commit.new_outstanding) - widen(commit.outstanding)) : '0);
      if (a4_valid_r) begin
        consumed_bytes_r <= consumed_bytes_r + 32'(a4_cost_r);
      end
      if (commit.valid && (commit.op == OP_ISSUE) && !commit_live) begin
        cancelled_issues_r <= cancelled_issues_r + 1'b1;
      end
      if (commit_live) begin
        case (commit.op)
          OP_ISSUE:  issued_bytes_r <= issued_bytes_r + CREDIT_BYTES;
          OP_RETURN: returned_bytes_r <= returned_bytes_r + widen(commit.amount);
          OP_SETTLE: settled_bytes_r <= settled_bytes_r + 32'(commit.retired);
          OP_RESET:  written_off_r <= written_off_r + widen(commit.outstanding);
          OP_SWEEP, OP_NONE: begin
          end
          default: begin
          end
        endcase
        if (commit.held[OUT_W-1]) begin
          negative_held_r <= negative_held_r + 1'b1;
        end
      end
      if (probe_sent) begin
        probes_r <= probes_r + 1'b1;
      end
    end
  end

  a_credit_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
    (issued_bytes_r - consumed_bytes_r - returned_bytes_r - settled_bytes_r - written_off_r) ==
    outstanding_r)
  else $error("pk_egr_sched_account: issued credit is not consumed, returned, settled or outstanding");

  a_held_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_live |-> !commit.held[OUT_W-1])
  else $error("pk_egr_sched_account: a VOQ held a negative charge");

  a_charge_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    st_r[7].valid |-> (st_r[7].charge <= OUT_W'(unsigned'(1 << OCC_W))))
  else $error("pk_egr_sched_account: charge of one VOQ beyond any pause threshold");

  a_settle_lowers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_live && (commit.op == OP_SETTLE)) |-> !commit.retired[OUT_W-1])
  else $error("pk_egr_sched_account: settle raised the outstanding");

  // A return argument fits the outstanding's width, two's complement
  a_return_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_return_valid |-> ((i_return_bytes[31:OUT_W-1] == '0) || (i_return_bytes[31:OUT_W-1] == '1)))
  else $error("pk_egr_sched_account: return argument beyond the outstanding's range");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> queue_push_ready)
  else $error("pk_egr_sched_account: holder queue overflow");

  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= QUEUE_CNT_W'(QUEUE_DEPTH))
  else $error("pk_egr_sched_account: more holders than queue entries");
`endif

  // verilator lint_off UNUSEDSIGNAL
  // The configuration carries every unit's fields, the queue count is kept
  // by the holder counter, and the commit stage needs only part of the
  // operation
  logic unused;
  assign unused = ^{i_cfg, i_return_bytes, queue_count, queue_push_ready, commit};
  // verilator lint_on UNUSEDSIGNAL

endmodule

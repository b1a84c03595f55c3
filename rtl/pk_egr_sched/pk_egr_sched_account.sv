// =============================================================================
// pk_egr_sched_account.sv : outstanding credit per source and port exposure
// =============================================================================

module pk_egr_sched_account
  import pk_pkg::*;
#(
  parameter  build_t      BUILD = BUILD_DEFAULT,
  localparam int unsigned SRC_W = $clog2(BUILD.devices),
  localparam int unsigned KEY_W = PORT_W + TC_W + SRC_W,
  localparam int unsigned EXP_W = OCC_W + 3
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  regs_cfg_t                                   i_cfg,
  input  logic                                        i_arrival_valid,
  input  egr_arrival_t                                i_arrival,
  input  logic                                        i_issue_valid,
  input  logic         [        KEY_W-1:0]            i_issue_key,
  output logic                                        o_issue_done,
  output logic                                        o_issue_ok,
  input  logic                                        i_return_valid,
  output logic                                        o_return_ready,
  input  logic         [        KEY_W-1:0]            i_return_key,
  input  logic         [             31:0]            i_return_bytes,
  input  logic                                        i_reset_valid,
  output logic                                        o_reset_ready,
  input  logic         [        KEY_W-1:0]            i_reset_key,
  input  logic         [BUILD.devices-1:0]            i_block,
  output logic                                        o_init_done,
  output logic         [    EGR_PORTS-1:0][EXP_W-1:0] o_exposure,
  output logic         [        EXP_W-1:0]            o_total
);

  // A source is charged, per port, its outstanding credit plus one worst_r-case
  // packet while that outstanding is positive. Sources with positive
  // outstanding hold a slot; the rest keep a debt (zero or negative) in RAM.
  localparam int unsigned DEVICES = BUILD.devices;
  localparam int unsigned VOQS = 1 << KEY_W;
  localparam int unsigned CAPACITY = BUILD.egr_pages * PAGE_BYTES;
  localparam int unsigned HOLDERS = 1 << $clog2((CAPACITY + MAX_PKT_BYTES - 1) / MAX_PKT_BYTES);
  localparam int unsigned HOLDER_W = $clog2(HOLDERS);
  localparam int unsigned OUT_W = OCC_W + 2;
  localparam int unsigned DEBT_W = 15;
  localparam int unsigned STAGES = 5;

  localparam logic [OUT_W-1:0] CREDIT = OUT_W'(CREDIT_BYTES);

  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_ISSUE  = 3'd1,
    OP_RETURN = 3'd2,
    OP_SWEEP  = 3'd3,
    OP_RESET  = 3'd4
  } op_e;

  // One operation on the per-source state as it passes the stages
  typedef struct packed {
    logic                valid;
    op_e                 op;
    logic                cancel;
    logic [KEY_W-1:0]    key;
    logic [OUT_W-1:0]    bytes;
    logic                hit;
    logic [HOLDER_W-1:0] slot;
    logic [DEBT_W-1:0]   debt;
    logic [OUT_W-1:0]    issued;
    logic [OUT_W-1:0]    consumed;
    logic [OUT_W-1:0]    late;
    logic                cand_valid;
    logic [HOLDER_W-1:0] cand;
    logic [OUT_W-1:0]    cand_consumed;
    logic [OUT_W-1:0]    outstanding;
    logic [OUT_W-1:0]    opened;
    logic                ok;
    logic                alloc;
    logic                remove;
    logic                debt_write;
    logic [OUT_W-1:0]    debt_value;
    logic [EXP_W-1:0]    delta;
    logic [OUT_W-1:0]    issued_new;
    logic                unmatched;
  } op_t;

  function automatic logic [EXP_W-1:0] widen(input logic [OUT_W-1:0] value);
    return {{(EXP_W - OUT_W) {value[OUT_W-1]}}, value};
  endfunction

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  logic [  HOLDERS-1:0]            slot_valid_r;
  logic [    KEY_W-1:0]            slot_key_r     [HOLDERS];
  logic [    OUT_W-1:0]            slot_issued_r  [HOLDERS];
  logic [    OUT_W-1:0]            slot_consumed_r[HOLDERS];

  logic [EGR_PORTS-1:0][EXP_W-1:0] expo_r;
  logic [    EXP_W-1:0]            total_r;
  logic [    EXP_W-1:0]            worst_r;

  // A packet costs its length plus the overhead, so one packet past a
  // positive balance reaches at most this far
  always_ff @(posedge i_clk) begin
    worst_r <= EXP_W'(MAX_PKT_BYTES - 1) + EXP_W'(i_cfg.pkt_overhead);
  end

  // ---------------------------------------------------------------------------
  // Arrivals
  // ---------------------------------------------------------------------------

  logic                a0_valid_r;
  logic [   KEY_W-1:0] a0_key_r;
  logic [   OUT_W-1:0] a0_cost_r;
  logic                a1_valid_r;
  logic [   KEY_W-1:0] a1_key_r;
  logic [   OUT_W-1:0] a1_cost_r;
  logic [ HOLDERS-1:0] a1_match_r;
  logic                a2_valid_r;
  logic [   KEY_W-1:0] a2_key_r;
  logic [   OUT_W-1:0] a2_cost_r;
  logic                a2_hit_r;
  logic [HOLDER_W-1:0] a2_slot_r;
  logic                a3_valid_r;
  logic [   KEY_W-1:0] a3_key_r;
  logic [   OUT_W-1:0] a3_cost_r;
  logic                a3_hit_r;
  logic [HOLDER_W-1:0] a3_slot_r;
  logic [   OUT_W-1:0] a3_consumed_r;
  logic                a_commit;
  logic [   OUT_W-1:0] a_consumed_new;
  logic                a_last_valid_r;
  logic [HOLDER_W-1:0] a_last_slot_r;
  logic [   OUT_W-1:0] a_last_value_r;
  logic                a_unmatched;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a0_valid_r <= 1'b0;
      a1_valid_r <= 1'b0;
      a2_valid_r <= 1'b0;
      a3_valid_r <= 1'b0;
    end else begin
      a0_valid_r <= i_arrival_valid && ({1'b0, i_arrival.src_dev} < (DEV_W + 1)'(DEVICES));
      a1_valid_r <= a0_valid_r;
      a2_valid_r <= a1_valid_r;
      a3_valid_r <= a2_valid_r;
    end
  end

  // Lookup, read and commit
  always_ff @(posedge i_clk) begin
    a0_key_r  <= {i_arrival.port, i_arrival.tc, i_arrival.src_dev[SRC_W-1:0]};
    a0_cost_r <= OUT_W'(i_arrival.length) + OUT_W'(i_cfg.pkt_overhead);

    a1_key_r  <= a0_key_r;
    a1_cost_r <= a0_cost_r;
    for (int unsigned slot = 0; slot < HOLDERS; slot++) begin
      a1_match_r[slot] <= slot_valid_r[slot] && (slot_key_r[slot] == a0_key_r);
    end

    a2_key_r  <= a1_key_r;
    a2_cost_r <= a1_cost_r;
    a2_hit_r  <= |a1_match_r;
    a2_slot_r <= '0;
    for (int unsigned slot = 0; slot < HOLDERS; slot++) begin
      if (a1_match_r[slot]) begin
        a2_slot_r <= HOLDER_W'(slot);
      end
    end

    a3_key_r      <= a2_key_r;
    a3_cost_r     <= a2_cost_r;
    a3_hit_r      <= a2_hit_r;
    a3_slot_r     <= a2_slot_r;
    a3_consumed_r <= slot_consumed_r[a2_slot_r];
  end

  // The slot is checked again at the commit, because a removal may have
  // landed since the lookup. The previous commit to the same slot is not yet
  // in the value read a stage earlier.
  assign a_commit       = a3_valid_r && a3_hit_r && slot_valid_r[a3_slot_r] &&
                          (slot_key_r[a3_slot_r] == a3_key_r);
  assign a_unmatched = a3_valid_r && !a_commit;
  assign a_consumed_new = ((a_last_valid_r && (a_last_slot_r == a3_slot_r)) ? a_last_value_r :
                           a3_consumed_r) + a3_cost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_last_valid_r <= 1'b0;
    end else begin
      a_last_valid_r <= a_commit;
    end
  end

  always_ff @(posedge i_clk) begin
    a_last_slot_r  <= a3_slot_r;
    a_last_value_r <= a_consumed_new;
    if (a_commit) begin
      slot_consumed_r[a3_slot_r] <= a_consumed_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Debt table and its clearing after reset
  // ---------------------------------------------------------------------------

  logic              init_r;
  logic [ KEY_W-1:0] init_addr_r;
  logic              debt_rd_en;
  logic [ KEY_W-1:0] debt_rd_addr;
  logic [DEBT_W-1:0] debt_rd_data;
  logic              debt_wr_en;
  logic [ KEY_W-1:0] debt_wr_addr;
  logic [DEBT_W-1:0] debt_wr_data;

  // Clearing walk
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

  pk_ram_1r1w #(
    .WIDTH(DEBT_W),
    .DEPTH(VOQS)
  ) u_debt_ram (
    .i_clk    (i_clk),
    .i_wr_en  (debt_wr_en),
    .i_wr_addr(debt_wr_addr),
    .i_wr_data(debt_wr_data),
    .i_rd_en  (debt_rd_en),
    .i_rd_addr(debt_rd_addr),
    .o_rd_data(debt_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Operation entry
  // ---------------------------------------------------------------------------

  op_t                 st_r            [1:STAGES];
  op_t                 entry;
  logic                conflict_issue;
  logic                conflict_reset;
  logic                conflict_return;
  logic                conflict_sweep;
  logic [HOLDER_W-1:0] sweep_r;
  logic                sweep_go;
  logic                take_reset;
  logic                take_return;

  // No two operations on one source are in flight, so each reads state that
  // no earlier operation will still change. An issue that meets a sweep
  // before its commit stage kills the sweep, which the sweeper repeats later.
  // Any other meeting cancels the issue, and a later decision retries it.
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

  logic [STAGES-1:1] kill_sweep;

  always_comb begin
    conflict_issue = 1'b0;
    kill_sweep     = '0;
    for (int unsigned index = 1; index <= STAGES; index++) begin
      if (st_r[index].valid && (st_r[index].key == i_issue_key)) begin
        if ((st_r[index].op == OP_SWEEP) && (index < STAGES)) begin
          kill_sweep[index[2:0]] = i_issue_valid;
        end else begin
          conflict_issue = 1'b1;
        end
      end
    end
  end

  assign conflict_reset = in_flight(st_r, i_reset_key);
  assign conflict_return = in_flight(st_r, i_return_key);
  assign conflict_sweep = in_flight(st_r, slot_key_r[sweep_r]);

  assign take_reset = !init_r && !i_issue_valid && i_reset_valid && !conflict_reset;
  assign take_return    = !init_r && !i_issue_valid && !take_reset && i_return_valid &&
                          !conflict_return;
  assign sweep_go       = !init_r && !i_issue_valid && !take_reset && !take_return &&
                          slot_valid_r[sweep_r] && !conflict_sweep;
  assign o_reset_ready = take_reset;
  assign o_return_ready = take_return;

  // Entry by priority
  always_comb begin
    entry = '0;
    if (i_issue_valid) begin
      entry.valid  = 1'b1;
      entry.op     = OP_ISSUE;
      entry.key    = i_issue_key;
      entry.cancel = conflict_issue || init_r;
    end else if (take_reset) begin
      entry.valid = 1'b1;
      entry.op    = OP_RESET;
      entry.key   = i_reset_key;
    end else if (take_return) begin
      entry.valid = 1'b1;
      entry.op    = OP_RETURN;
      entry.key   = i_return_key;
      entry.bytes = OUT_W'(i_return_bytes);
    end else if (sweep_go) begin
      entry.valid = 1'b1;
      entry.op    = OP_SWEEP;
      entry.key   = slot_key_r[sweep_r];
    end
  end

  // The sweeper steps past empty slots at once and past busy ones later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (sweep_go || !slot_valid_r[sweep_r]) begin
      sweep_r <= sweep_r + 1'b1;
    end
  end

  assign debt_rd_en   = entry.valid;
  assign debt_rd_addr = entry.key;

  // ---------------------------------------------------------------------------
  // Free slot candidate
  // ---------------------------------------------------------------------------

  // Slots handed to issues still in the pipeline are kept out of the next
  // candidate.
  logic [ HOLDERS-1:0] free_mask;
  logic                cand_valid_r;
  logic [HOLDER_W-1:0] cand_r;

  always_comb begin
    free_mask = ~slot_valid_r;
    for (int unsigned index = 3; index <= STAGES; index++) begin
      if (st_r[index].valid && (st_r[index].op == OP_ISSUE) && st_r[index].cand_valid) begin
        free_mask[st_r[index].cand] = 1'b0;
      end
    end
    if (st_r[2].valid && (st_r[2].op == OP_ISSUE) && cand_valid_r) begin
      free_mask[cand_r] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_r       <= '0;
    end else begin
      cand_valid_r <= |free_mask;
      for (int slot = int'(HOLDERS) - 1; slot >= 0; slot--) begin
        if (free_mask[slot]) begin
          cand_r <= HOLDER_W'(unsigned'(slot));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operation stages
  // ---------------------------------------------------------------------------

  // Stage 1 looks up the slot, stage 2 reads the slot totals and the debt,
  // stage 3 forms the outstanding, stage 4 decides and stage 5 commits.
  // Arrivals committed to the slot after its read are added up as they pass.
  logic [HOLDERS-1:0] match_r;
  logic [  OUT_W-1:0] late_now  [     2:4];
  logic [  OUT_W-1:0] late_next;
  op_t                st_nxt    [1:STAGES];

  always_comb begin
    for (int unsigned index = 2; index <= 4; index++) begin
      late_now[index] = (a_commit && st_r[index].hit && (a3_slot_r == st_r[index].slot)) ?
          a3_cost_r : '0;
    end
    // The arrival one stage before its commit lands in the commit cycle of
    // the operation now deciding, so the decision counts it already
    late_next = (a2_valid_r && a2_hit_r && st_r[4].hit && (a2_slot_r == st_r[4].slot)) ?
        a2_cost_r : '0;
  end

  always_comb begin
    logic [OUT_W-1:0] signed_debt;

    st_nxt[1]        = entry;

    // Slot lookup
    st_nxt[2]        = st_r[1];
    st_nxt[2].cancel = st_r[1].cancel || kill_sweep[1];
    st_nxt[2].hit    = |match_r;
    for (int unsigned slot = 0; slot < HOLDERS; slot++) begin
      if (match_r[slot]) begin
        st_nxt[2].slot = HOLDER_W'(slot);
      end
    end

    // Totals, debt and candidate
    st_nxt[3]               = st_r[2];
    st_nxt[3].cancel        = st_r[2].cancel || kill_sweep[2];
    st_nxt[3].debt          = debt_rd_data;
    st_nxt[3].issued        = slot_issued_r[st_r[2].slot];
    st_nxt[3].consumed      = slot_consumed_r[st_r[2].slot];
    st_nxt[3].late          = late_now[2];
    st_nxt[3].cand_valid    = cand_valid_r;
    st_nxt[3].cand          = cand_r;
    st_nxt[3].cand_consumed = slot_consumed_r[cand_r];

    // Outstanding of a slot holder, or the opening value of a new holder
    signed_debt             = {{(OUT_W - DEBT_W) {st_r[3].debt[DEBT_W-1]}}, st_r[3].debt};
    st_nxt[4]               = st_r[3];
    st_nxt[4].cancel        = st_r[3].cancel || kill_sweep[3];
    st_nxt[4].outstanding   = st_r[3].issued - st_r[3].consumed - st_r[3].late;
    st_nxt[4].opened        = signed_debt + CREDIT;
    st_nxt[4].late          = late_now[3];

    // Decision
    st_nxt[5]               = st_r[4];
    st_nxt[5].cancel        = st_r[4].cancel || kill_sweep[4];
    st_nxt[5].late          = st_r[4].late + late_now[4] + late_next;
    st_nxt[5].ok            = 1'b0;
    st_nxt[5].alloc         = 1'b0;
    st_nxt[5].remove        = 1'b0;
    st_nxt[5].debt_write    = 1'b0;
    st_nxt[5].debt_value    = '0;
    st_nxt[5].delta         = '0;
    st_nxt[5].issued_new    = st_r[4].issued;
    st_nxt[5].unmatched     = 1'b0;
    case (st_r[4].op)
      OP_ISSUE: begin
        // A device whose reset arrived meanwhile gets nothing
        if (st_r[4].cancel || i_block[st_r[4].key[SRC_W-1:0]]) begin
          st_nxt[5].ok = 1'b0;
        end else if (st_r[4].hit) begin
          st_nxt[5].ok         = 1'b1;
          st_nxt[5].delta      = EXP_W'(CREDIT);
          st_nxt[5].issued_new = st_r[4].issued + CREDIT;
        end else if (!st_r[4].opened[OUT_W-1] && (st_r[4].opened != '0)) begin
          st_nxt[5].ok         = st_r[4].cand_valid;
          st_nxt[5].alloc      = st_r[4].cand_valid;
          st_nxt[5].slot       = st_r[4].cand;
          st_nxt[5].debt_write = st_r[4].cand_valid;
          st_nxt[5].delta      = EXP_W'(st_r[4].opened) + worst_r;
          st_nxt[5].issued_new = st_r[4].opened + st_r[4].cand_consumed;
        end else begin
          st_nxt[5].ok         = 1'b1;
          st_nxt[5].debt_write = 1'b1;
          st_nxt[5].debt_value = st_r[4].opened;
        end
      end
      OP_RETURN: begin
        if (st_r[4].hit) begin
          st_nxt[5].delta      = '0 - EXP_W'(st_r[4].bytes);
          st_nxt[5].issued_new = st_r[4].issued - st_r[4].bytes;
        end else begin
          st_nxt[5].unmatched = 1'b1;
        end
      end
      OP_SWEEP: begin
        if (st_r[4].hit && !st_r[4].cancel && !kill_sweep[4] &&
            (st_r[4].outstanding[OUT_W-1] || (st_r[4].outstanding == '0))) begin
          st_nxt[5].remove     = 1'b1;
          st_nxt[5].debt_write = 1'b1;
          st_nxt[5].debt_value = st_r[4].outstanding;
          st_nxt[5].delta      = '0 - widen(st_r[4].outstanding) - worst_r;
        end
      end
      OP_RESET: begin
        st_nxt[5].debt_write = 1'b1;
        if (st_r[4].hit) begin
          st_nxt[5].remove = 1'b1;
          st_nxt[5].delta  = '0 - widen(st_r[4].outstanding) - worst_r;
        end
      end
      OP_NONE: begin
      end
      default: begin
      end
    endcase
  end

  // Stage contents need no reset, their valid flags do
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 1; index <= STAGES; index++) begin
      st_r[index] <= st_nxt[index];
      if (!i_rst_n) begin
        st_r[index].valid <= 1'b0;
      end
    end
    for (int unsigned slot = 0; slot < HOLDERS; slot++) begin
      match_r[slot] <= slot_valid_r[slot] && (slot_key_r[slot] == entry.key);
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  // A removal takes out what the slot holds at its commit, so arrivals that
  // reached it after its read are given back.
  op_t              commit;
  logic [EXP_W-1:0] commit_delta;
  logic [OUT_W-1:0] commit_debt;

  assign commit = st_r[STAGES];
  assign commit_delta = commit.remove ? (commit.delta + EXP_W'(commit.late)) : commit.delta;
  assign commit_debt  = (commit.op == OP_SWEEP) ? (commit.debt_value - commit.late) :
      commit.debt_value;

  assign o_issue_done = commit.valid && (commit.op == OP_ISSUE);
  assign o_issue_ok = commit.ok;

  assign debt_wr_en = init_r || (commit.valid && commit.debt_write);
  assign debt_wr_addr = init_r ? init_addr_r : commit.key;
  assign debt_wr_data = init_r ? '0 : commit_debt[DEBT_W-1:0];

  // Slot table writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else if (commit.valid) begin
      if (commit.alloc) begin
        slot_valid_r[commit.slot] <= 1'b1;
      end
      if (commit.remove) begin
        slot_valid_r[commit.slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit.valid && (commit.alloc || (commit.hit && (commit.op == OP_RETURN)) ||
                         (commit.hit && (commit.op == OP_ISSUE) && commit.ok))) begin
      slot_key_r[commit.slot]    <= commit.key;
      slot_issued_r[commit.slot] <= commit.issued_new;
    end
  end

  // Exposure per port and in total. Both deltas are registered first, so
  // the counters follow the slot table one cycle later.
  logic              a4_valid_r;
  logic [PORT_W-1:0] a4_port_r;
  logic [ EXP_W-1:0] a4_cost_r;
  logic              i6_valid_r;
  logic [PORT_W-1:0] i6_port_r;
  logic [ EXP_W-1:0] i6_delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a4_valid_r <= 1'b0;
      i6_valid_r <= 1'b0;
      expo_r     <= '0;
      total_r    <= '0;
    end else begin
      a4_valid_r <= a_commit;
      i6_valid_r <= commit.valid;
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        expo_r[port] <= expo_r[port] -
            ((a4_valid_r && (a4_port_r == PORT_W'(port))) ? a4_cost_r : '0) +
            ((i6_valid_r && (i6_port_r == PORT_W'(port))) ? i6_delta_r : '0);
      end
      total_r <= total_r - (a4_valid_r ? a4_cost_r : '0) + (i6_valid_r ? i6_delta_r : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    a4_port_r  <= a3_key_r[KEY_W-1-:PORT_W];
    a4_cost_r  <= EXP_W'(a3_cost_r);
    i6_port_r  <= commit.key[KEY_W-1-:PORT_W];
    i6_delta_r <= commit_delta;
  end

  assign o_exposure = expo_r;
  assign o_total    = total_r;

  // verilator lint_off UNUSEDSIGNAL
  // The configuration carries every unit's fields, and the commit stage
  // needs only part of the operation
  logic unused;
  assign unused = ^{i_cfg, commit};
  // verilator lint_on UNUSEDSIGNAL


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Totals of the credit invariant. Issued equals consumed plus returned plus
  // written off (peer resets) plus outstanding, where outstanding is what the
  // slots hold plus the debts.
  logic [31:0] issued_bytes_r;
  logic [31:0] consumed_bytes_r;
  logic [31:0] returned_bytes_r;
  logic [31:0] written_off_r;
  logic [31:0] debt_sum_r;
  logic [31:0] unmatched_arrivals_r;
  logic [31:0] unmatched_returns_r;
  logic [31:0] cancelled_issues_r;
  logic [31:0] slot_sum;
  logic [31:0] old_debt;
  logic [31:0] new_debt;
  logic [31:0] removed;

  assign old_debt = {{(32 - DEBT_W) {commit.debt[DEBT_W-1]}}, commit.debt};
  assign new_debt = commit.debt_write ? {{(32 - DEBT_W) {commit_debt[DEBT_W-1]}},
                                         commit_debt[DEBT_W-1:0]} : old_debt;
  assign removed  = {{(32 - OUT_W) {commit.outstanding[OUT_W-1]}}, commit.outstanding} -
                    32'(commit.late);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init_r) begin
      issued_bytes_r       <= '0;
      consumed_bytes_r     <= '0;
      returned_bytes_r     <= '0;
      written_off_r        <= '0;
      debt_sum_r           <= '0;
      unmatched_arrivals_r <= '0;
      unmatched_returns_r  <= '0;
      cancelled_issues_r   <= '0;
    end else begin
      if (a_commit) begin
        consumed_bytes_r <= consumed_bytes_r + 32'(a3_cost_r);
      end
      if (a_unmatched) begin
        unmatched_arrivals_r <= unmatched_arrivals_r + 1'b1;
      end
      if (commit.valid) begin
        if ((commit.op == OP_ISSUE) && commit.ok) begin
          issued_bytes_r <= issued_bytes_r + CREDIT_BYTES;
        end
        if ((commit.op == OP_ISSUE) && commit.cancel) begin
          cancelled_issues_r <= cancelled_issues_r + 1'b1;
        end
        if ((commit.op == OP_RETURN) && commit.hit) begin
          returned_bytes_r <= returned_bytes_r + 32'(commit.bytes);
        end
        if (commit.unmatched) begin
          unmatched_returns_r <= unmatched_returns_r + 1'b1;
        end
        if (commit.op == OP_RESET) begin
          written_off_r <= written_off_r + (commit.hit ? removed : old_debt);
        end
        if (commit.debt_write && !(commit.op == OP_ISSUE && !commit.ok)) begin
          debt_sum_r <= debt_sum_r - old_debt + new_debt;
        end
      end
    end
  end

  always_comb begin
    logic [OUT_W-1:0] held;
    slot_sum = '0;
    for (int unsigned slot = 0; slot < HOLDERS; slot++) begin
      held = slot_issued_r[slot] - slot_consumed_r[slot];
      if (slot_valid_r[slot]) begin
        slot_sum = slot_sum + {{(32 - OUT_W) {held[OUT_W-1]}}, held};
      end
    end
  end

  a_credit_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
    (issued_bytes_r - consumed_bytes_r - returned_bytes_r - written_off_r) ==
    (slot_sum + debt_sum_r))
  else $error("pk_egr_sched_account: issued credit is not consumed, returned or outstanding");

  // The exposure of each port, with the deltas still on their way to the
  // counters, is exactly the charge of its slot holders
  logic [EGR_PORTS-1:0][EXP_W-1:0] expo_check;
  logic [EGR_PORTS-1:0][EXP_W-1:0] expo_due;
  logic [    EXP_W-1:0]            total_check;

  always_comb begin
    expo_check  = '0;
    total_check = '0;
    for (int unsigned slot = 0; slot < HOLDERS; slot++) begin
      if (slot_valid_r[slot]) begin
        expo_check[slot_key_r[slot][KEY_W-1-:PORT_W]] =
          expo_check[slot_key_r[slot][KEY_W-1-:PORT_W]] +
          widen(slot_issued_r[slot] - slot_consumed_r[slot]) + worst_r;
      end
    end
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      expo_due[port] = expo_r[port] -
          ((a4_valid_r && (a4_port_r == PORT_W'(port))) ? a4_cost_r : '0) +
          ((i6_valid_r && (i6_port_r == PORT_W'(port))) ? i6_delta_r : '0);
      total_check = total_check + expo_check[port];
    end
  end

  a_exposure_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expo_due == expo_check)
  else $error("pk_egr_sched_account: port exposure differs from its slot holders");

  a_total_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (total_r - (a4_valid_r ? a4_cost_r : '0) + (i6_valid_r ? i6_delta_r : '0)) == total_check)
  else $error("pk_egr_sched_account: total exposure differs from the ports");

  a_one_slot_per_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit.valid && commit.alloc) |-> !slot_valid_r[commit.slot])
  else $error("pk_egr_sched_account: slot handed out twice");

  a_debt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit.valid && commit.debt_write && !init_r) |->
    ((commit_debt == '0) || (commit_debt[OUT_W-1] && (('0 - commit_debt) <= worst_r[OUT_W-1:0]))))
  else $error("pk_egr_sched_account: debt outside one worst_r-case packet");

  a_return_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_return |-> (i_return_bytes[31:OUT_W-2] == '0))
  else $error("pk_egr_sched_account: credit return larger than any outstanding");
`endif

endmodule

// =============================================================================
// pk_reo_ctx.sv : context table pipeline and turn entries
// =============================================================================

module pk_reo_ctx
  import pk_pkg::*;
  import pk_reo_pkg::*;
#(
  parameter  build_t      BUILD = BUILD_DEFAULT,
  localparam int unsigned LISTS = BUILD.links + 1
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic [STAMP_W-1:0]        i_now,

  // Arrivals from the input stage
  input  logic                      i_arrival_valid,
  output logic                      o_arrival_ready,
  input  logic [CTX_W-1:0]          i_arrival_ctx,
  input  logic [LINK_W-1:0]         i_arrival_list,
  input  link_t                     i_arrival_link,

  // Cells outside the window
  output logic                      o_drop_valid,
  output cell_ref_t                 o_drop_cell,

  // Age flag updates
  output logic                      o_age_arrive_valid,
  output logic [CTX_W-1:0]          o_age_arrive_ctx,
  output logic                      o_age_arrive_in_order,
  output logic [STAMP_W-1:0]        o_age_arrive_stamp,
  output logic                      o_age_load_valid,
  output logic [CTX_W-1:0]          o_age_load_ctx,
  output logic                      o_age_load_from_ready,
  output logic                      o_age_store_valid,
  output logic [CTX_W-1:0]          o_age_store_ctx,
  output logic                      o_age_store_requeue,
  output logic                      o_age_store_held,
  output logic [STAMP_W-1:0]        o_age_store_oldest,

  // Turn candidates
  input  logic                      i_flush_valid,
  input  logic [CTX_W-1:0]          i_flush_ctx,
  input  logic                      i_flush_keep,
  output logic                      o_flush_take,
  input  logic                      i_expired_valid,
  input  logic [CTX_W-1:0]          i_expired_ctx,
  output logic                      o_expired_take,
  input  logic                      i_ready_valid,
  input  logic [CTX_W-1:0]          i_ready_ctx,
  output logic                      o_ready_pop,

  // Ownership queries
  input  logic [CTX_W-1:0]          i_query_ctx,
  output logic                      o_query_owned,
  // verilator lint_off UNUSEDSIGNAL
  // Devices beyond the build are dropped before this query
  input  logic [DEV_W-1:0]          i_busy_dev,
  // verilator lint_on UNUSEDSIGNAL
  output logic                      o_busy_dev,

  // Walker
  output logic                      o_walk_valid,
  output logic [ENTRY_W-1:0]        o_walk_entry,
  output logic [CTX_W-1:0]          o_walk_ctx,
  output turn_e                     o_walk_turn,
  output list_t [LISTS-1:0]         o_walk_lists,
  output logic [SEQ_W-1:0]          o_walk_rel_seq,
  output logic                      o_others_waiting,
  output logic                      o_absorb_valid,
  output logic [LINK_W-1:0]         o_absorb_list,
  output link_t                     o_absorb_link,
  input  logic                      i_own_valid,
  input  logic [ENTRY_W-1:0]        i_own_entry,
  input  logic                      i_own_walking,
  input  list_t [LISTS-1:0]         i_own_lists,
  input  logic [SEQ_W-1:0]          i_own_rel_seq,
  input  logic [SEQ_W-1:0]          i_own_rel_plus,
  input  logic [SEQ_W-1:0]          i_own_rel_jump,
  input  logic                      i_advance,
  input  logic                      i_jump,
  input  logic                      i_end_valid,
  input  logic                      i_scan_valid,
  input  logic [ENTRY_W-1:0]        i_scan_entry,
  input  logic                      i_scan_held,
  input  logic [STAMP_W-1:0]        i_scan_oldest,
  input  logic                      i_scan_ready,

  // Link table read
  input  logic                      i_link_rd_en,
  // verilator lint_off UNUSEDSIGNAL
  // Slot fields are full width, the table holds the build's slots
  input  logic [SLOT_W-1:0]         i_link_rd_slot,
  // verilator lint_on UNUSEDSIGNAL
  output link_t                     o_link_rd_data,

  output logic                      o_init_done
);

  localparam int unsigned CONTEXTS    = BUILD.reo_contexts;
  localparam int unsigned CTX_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned SLOTS       = BUILD.reo_slots;
  localparam int unsigned DEVICES     = BUILD.devices;
  localparam int unsigned DEV_INDEX_W = $clog2(DEVICES);
  localparam int unsigned ENTRIES     = REO_ENTRIES;
  localparam int unsigned HISTORY     = 2;
  localparam int unsigned LINK_BITS   = $bits(link_t);

  typedef struct packed {
    logic [SEQ_W-1:0]  rel_seq;
    list_t [LISTS-1:0] lists;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  typedef enum logic [1:0] {
    OP_NONE    = 2'd0,
    OP_ARRIVAL = 2'd1,
    OP_LOAD    = 2'd2
  } op_e;

  typedef struct packed {
    op_e                kind;
    logic [CTX_W-1:0]   ctx;
    logic [LINK_W-1:0]  list;
    link_t              link;
    logic [ENTRY_W-1:0] entry;
  } op_t;

  typedef enum logic [2:0] {
    ENTRY_FREE  = 3'd0,
    ENTRY_LOAD  = 3'd1,
    ENTRY_OWN   = 3'd2,
    ENTRY_SCAN  = 3'd3,
    ENTRY_STORE = 3'd4
  } entry_state_e;

  function automatic record_t fresh_record();
    return '0;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Context fields are full width, devices beyond the build never arrive
  function automatic logic [CTX_INDEX_W-1:0] index_of(logic [CTX_W-1:0] ctx);
    return ctx[CTX_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------

  // Every record is written once after reset, because RAM contents are
  // undefined and the table is too wide to reset.
  logic                   init_done_r;
  logic [CTX_INDEX_W-1:0] init_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_index_r <= init_index_r + 1'b1;
      if (init_index_r == CTX_INDEX_W'(CONTEXTS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  entry_state_e       state_r         [ENTRIES];
  logic [CTX_W-1:0]   entry_ctx_r     [ENTRIES];
  turn_e              entry_turn_r    [ENTRIES];
  logic               from_ready_r    [ENTRIES];
  record_t            rec_r           [ENTRIES];
  logic               abs_ready_r     [ENTRIES];
  logic               abs_since_r     [ENTRIES];
  logic [STAMP_W-1:0] abs_stamp_r     [ENTRIES];
  logic               scan_held_r     [ENTRIES];
  logic [STAMP_W-1:0] scan_oldest_r   [ENTRIES];
  logic               scan_ready_r    [ENTRIES];

  logic [ENTRY_W-1:0] alloc_ptr_r;
  logic [ENTRY_W-1:0] walk_ptr_r;
  logic               walking;

  assign walking = (state_r[walk_ptr_r] == ENTRY_OWN);

  function automatic logic [ENTRY_W-1:0] next_entry(logic [ENTRY_W-1:0] entry);
    return (entry == ENTRY_W'(ENTRIES - 1)) ? '0 : entry + 1'b1;
  endfunction

  function automatic logic owning(entry_state_e state);
    return (state == ENTRY_OWN) || (state == ENTRY_SCAN) || (state == ENTRY_STORE);
  endfunction

  // ---------------------------------------------------------------------------
  // Write-back choice
  // ---------------------------------------------------------------------------

  // A finished entry writes its record in a cycle whose last stage carries
  // no arrival, so the write port and the entry's own updates stay free.
  op_t                c4_op_r;
  logic               store_now;
  logic [ENTRY_W-1:0] store_entry;

  always_comb begin
    store_now   = 1'b0;
    store_entry = '0;
    for (int unsigned entry = ENTRIES; entry > 0; entry--) begin
      if (state_r[entry-1] == ENTRY_STORE) begin
        store_now   = 1'b1;
        store_entry = ENTRY_W'(entry - 1);
      end
    end
    if (!init_done_r || (c4_op_r.kind == OP_ARRIVAL)) begin
      store_now = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Turn choice
  // ---------------------------------------------------------------------------

  function automatic logic claimed(logic [CTX_W-1:0] ctx, entry_state_e states[ENTRIES],
                                   logic [CTX_W-1:0] ctxs[ENTRIES]);
    logic hit;
    hit = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if ((states[entry] != ENTRY_FREE) && (ctxs[entry] == ctx)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic               flush_ok;
  logic               expired_ok;
  logic               ready_ok;
  logic               load_issue;
  logic [CTX_W-1:0]   load_ctx;
  turn_e              load_turn;

  assign flush_ok   = i_flush_valid && !claimed(i_flush_ctx, state_r, entry_ctx_r);
  assign expired_ok = i_expired_valid && !claimed(i_expired_ctx, state_r, entry_ctx_r);
  assign ready_ok   = i_ready_valid && !claimed(i_ready_ctx, state_r, entry_ctx_r);
  assign load_issue = init_done_r && (state_r[alloc_ptr_r] == ENTRY_FREE) &&
                      (flush_ok || expired_ok || ready_ok);

  assign o_flush_take   = load_issue && flush_ok;
  assign o_expired_take = load_issue && !flush_ok && expired_ok;
  assign o_ready_pop    = load_issue && !flush_ok && !expired_ok;

  always_comb begin
    if (flush_ok) begin
      load_ctx  = i_flush_ctx;
      load_turn = i_flush_keep ? TURN_FLUSH_KEEP : TURN_FLUSH;
    end else if (expired_ok) begin
      load_ctx  = i_expired_ctx;
      load_turn = TURN_LOSS;
    end else begin
      load_ctx  = i_ready_ctx;
      load_turn = TURN_NORMAL;
    end
  end

  assign o_arrival_ready = init_done_r && !load_issue;

  // ---------------------------------------------------------------------------
  // Pipeline stages 0 to 3
  // ---------------------------------------------------------------------------

  op_t     c0_op;
  op_t     c1_op_r;
  op_t     c2_op_r;
  op_t     c3_op_r;
  record_t ram_rd_data;

  always_comb begin
    c0_op       = '0;
    c0_op.kind  = OP_NONE;
    if (load_issue) begin
      c0_op.kind  = OP_LOAD;
      c0_op.ctx   = load_ctx;
      c0_op.entry = alloc_ptr_r;
    end else if (i_arrival_valid && o_arrival_ready) begin
      c0_op.kind = OP_ARRIVAL;
      c0_op.ctx  = i_arrival_ctx;
      c0_op.list = i_arrival_list;
      c0_op.link = i_arrival_link;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_op_r.kind <= OP_NONE;
      c2_op_r.kind <= OP_NONE;
      c3_op_r.kind <= OP_NONE;
    end else begin
      c1_op_r.kind <= c0_op.kind;
      c2_op_r.kind <= c1_op_r.kind;
      c3_op_r.kind <= c2_op_r.kind;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_op_r.ctx   <= c0_op.ctx;
    c1_op_r.list  <= c0_op.list;
    c1_op_r.link  <= c0_op.link;
    c1_op_r.entry <= c0_op.entry;
    c2_op_r.ctx   <= c1_op_r.ctx;
    c2_op_r.list  <= c1_op_r.list;
    c2_op_r.link  <= c1_op_r.link;
    c2_op_r.entry <= c1_op_r.entry;
    c3_op_r.ctx   <= c2_op_r.ctx;
    c3_op_r.list  <= c2_op_r.list;
    c3_op_r.link  <= c2_op_r.link;
    c3_op_r.entry <= c2_op_r.entry;
  end

  // ---------------------------------------------------------------------------
  // Table writes and forwarding
  // ---------------------------------------------------------------------------

  logic                   wr_valid;
  logic [CTX_INDEX_W-1:0] wr_index;
  record_t                wr_data;
  logic                   c4_write_r;
  record_t                c4_rec_r;

  always_comb begin
    wr_valid = 1'b0;
    wr_index = index_of(c4_op_r.ctx);
    wr_data  = c4_rec_r;
    if (!init_done_r) begin
      wr_valid = 1'b1;
      wr_index = init_index_r;
      wr_data  = fresh_record();
    end else if (c4_write_r) begin
      wr_valid = 1'b1;
    end else if (store_now) begin
      wr_valid = 1'b1;
      wr_index = index_of(entry_ctx_r[store_entry]);
      wr_data  = is_flush(entry_turn_r[store_entry]) ? fresh_record() : rec_r[store_entry];
    end
  end

  // The read is issued in stage 1 from registers, and the wrapper's output
  // register is the stage 3 data. Stage 3 takes it only in that cycle, so
  // the register needs no hold.
  pk_ram_1r1w #(
    .WIDTH       (RECORD_W),
    .DEPTH       (CONTEXTS),
    .HOLD_OUTPUT (1'b0)
  ) u_table (
    .i_clk     (i_clk),
    .i_wr_en   (wr_valid),
    .i_wr_addr (wr_index),
    .i_wr_data (wr_data),
    .i_rd_en   (c1_op_r.kind != OP_NONE),
    .i_rd_addr (index_of(c1_op_r.ctx)),
    .o_rd_data (ram_rd_data)
  );

  // Writes of the last two cycles and of this one are not yet in the data
  // read two cycles ago
  logic                   hist_valid_r [HISTORY];
  logic [CTX_INDEX_W-1:0] hist_index_r [HISTORY];
  record_t                hist_data_r  [HISTORY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned age = 0; age < HISTORY; age++) begin
        hist_valid_r[age] <= 1'b0;
      end
    end else begin
      hist_valid_r[0] <= wr_valid;
      for (int unsigned age = 1; age < HISTORY; age++) begin
        hist_valid_r[age] <= hist_valid_r[age-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hist_index_r[0] <= wr_index;
    hist_data_r[0]  <= wr_data;
    for (int unsigned age = 1; age < HISTORY; age++) begin
      hist_index_r[age] <= hist_index_r[age-1];
      hist_data_r[age]  <= hist_data_r[age-1];
    end
  end

  // The newest matching write wins. The choice is made on the match bits
  // first, so the record passes one AND-OR instead of a chain.
  record_t            c3_rec;
  logic [HISTORY:0]   c3_hit;
  logic [HISTORY:0]   c3_pick;
  logic               c3_stored;

  always_comb begin
    c3_hit[0] = wr_valid && (wr_index == index_of(c3_op_r.ctx));
    for (int unsigned age = 0; age < HISTORY; age++) begin
      c3_hit[age+1] = hist_valid_r[age] && (hist_index_r[age] == index_of(c3_op_r.ctx));
    end
    for (int unsigned age = 0; age <= HISTORY; age++) begin
      c3_pick[age] = c3_hit[age];
      for (int unsigned newer = 0; newer < age; newer++) begin
        c3_pick[age] = c3_pick[age] && !c3_hit[newer];
      end
    end
    c3_stored = (c3_hit == '0);

    c3_rec = record_t'({RECORD_W{c3_stored}} & RECORD_W'(ram_rd_data)) |
             record_t'({RECORD_W{c3_pick[0]}} & RECORD_W'(wr_data));
    for (int unsigned age = 0; age < HISTORY; age++) begin
      c3_rec = c3_rec | record_t'({RECORD_W{c3_pick[age+1]}} & RECORD_W'(hist_data_r[age]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: ownership and append
  // ---------------------------------------------------------------------------

  logic               c3_owned;
  logic [ENTRY_W-1:0] c3_owner;

  always_comb begin
    c3_owned = 1'b0;
    c3_owner = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (owning(state_r[entry]) && (entry_ctx_r[entry] == c3_op_r.ctx) &&
          !(store_now && (store_entry == ENTRY_W'(entry)))) begin
        c3_owned = 1'b1;
        c3_owner = ENTRY_W'(entry);
      end
    end
  end

  logic [SEQ_W-1:0] c3_distance;
  logic             c3_drop;
  record_t          c3_new;
  logic             c3_link_write;
  logic [SLOT_W-1:0] c3_link_slot;

  // A cell is stamped here, so the stamp that the age flags get in stage 4
  // is the tick of the cycle before, which an open timer uses as well
  link_t c3_link;

  always_comb begin
    c3_link       = c3_op_r.link;
    c3_link.stamp = i_now;
  end

  always_comb begin
    c3_distance   = c3_op_r.link.seq - c3_rec.rel_seq;
    c3_drop       = c3_distance[SEQ_W-1];
    c3_new        = c3_rec;
    c3_link_write = !c3_drop && c3_rec.lists[c3_op_r.list].busy;
    c3_link_slot  = c3_rec.lists[c3_op_r.list].tail;
    if (c3_rec.lists[c3_op_r.list].busy) begin
      c3_new.lists[c3_op_r.list].tail = c3_op_r.link.location.slot;
    end else begin
      c3_new.lists[c3_op_r.list].busy = 1'b1;
      c3_new.lists[c3_op_r.list].head = c3_link;
      c3_new.lists[c3_op_r.list].tail = c3_op_r.link.location.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: write, absorb or drop
  // ---------------------------------------------------------------------------

  logic               c4_owned_r;
  logic [ENTRY_W-1:0] c4_owner_r;
  logic               c4_drop_r;
  logic               c4_in_order_r;
  logic               c4_link_write_r;
  logic [SLOT_W-1:0]  c4_link_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_op_r.kind <= OP_NONE;
      c4_write_r   <= 1'b0;
    end else begin
      c4_op_r.kind <= c3_op_r.kind;
      c4_write_r   <= (c3_op_r.kind == OP_ARRIVAL) && !c3_owned && !c3_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    c4_op_r.ctx     <= c3_op_r.ctx;
    c4_op_r.list    <= c3_op_r.list;
    c4_op_r.link    <= c3_link;
    c4_op_r.entry   <= c3_op_r.entry;
    c4_owned_r      <= c3_owned;
    c4_owner_r      <= c3_owner;
    c4_drop_r       <= c3_drop;
    c4_in_order_r   <= (c3_distance == '0);
    c4_link_write_r <= c3_link_write;
    c4_link_slot_r  <= c3_link_slot;
    c4_rec_r        <= c3_new;
  end

  // An owned context is checked against the entry's release point of this
  // cycle, which the walker may have moved since stage 3. While the walker
  // holds the context in flight, its copy is the record.
  logic             c4_arrival;
  logic             absorb;
  logic             absorb_drop;
  logic [SEQ_W-1:0] absorb_distance;
  logic             owner_busy;
  logic [SLOT_W-1:0] owner_tail;
  logic             own_sel;
  logic [SEQ_W-1:0] owner_rel_seq;

  assign own_sel         = i_own_valid && (i_own_entry == c4_owner_r);
  assign c4_arrival      = (c4_op_r.kind == OP_ARRIVAL);
  assign owner_busy      = own_sel ? i_own_lists[c4_op_r.list].busy :
                                     rec_r[c4_owner_r].lists[c4_op_r.list].busy;
  assign owner_tail      = own_sel ? i_own_lists[c4_op_r.list].tail :
                                     rec_r[c4_owner_r].lists[c4_op_r.list].tail;
  assign owner_rel_seq   = own_sel ? i_own_rel_seq : rec_r[c4_owner_r].rel_seq;
  assign absorb_distance = c4_op_r.link.seq - owner_rel_seq;
  assign absorb_drop     = absorb_distance[SEQ_W-1];
  assign absorb          = c4_arrival && c4_owned_r && !absorb_drop;

  assign o_drop_valid = c4_arrival && (c4_owned_r ? absorb_drop : c4_drop_r);
  assign o_drop_cell  = c4_op_r.link.location;

  // The walked entry's arrivals go to the walker as well, which holds the
  // record from its load on
  assign o_absorb_valid = absorb && walking && (c4_owner_r == walk_ptr_r);
  assign o_absorb_list  = c4_op_r.list;
  assign o_absorb_link  = c4_op_r.link;

  logic              link_wr_en;
  // verilator lint_off UNUSEDSIGNAL
  // Slot fields are full width, the table holds the build's slots
  logic [SLOT_W-1:0] link_wr_slot;
  // verilator lint_on UNUSEDSIGNAL

  assign link_wr_en   = c4_arrival && (c4_owned_r ? (absorb && owner_busy) : c4_link_write_r);
  assign link_wr_slot = c4_owned_r ? owner_tail : c4_link_slot_r;

  // The walker uses a successor word only in its landing cycle
  pk_ram_1r1w #(
    .WIDTH       ($bits(link_t)),
    .DEPTH       (SLOTS),
    .HOLD_OUTPUT (1'b0)
  ) u_links (
    .i_clk     (i_clk),
    .i_wr_en   (link_wr_en),
    .i_wr_addr (link_wr_slot[$clog2(SLOTS)-1:0]),
    .i_wr_data (c4_op_r.link),
    .i_rd_en   (i_link_rd_en),
    .i_rd_addr (i_link_rd_slot[$clog2(SLOTS)-1:0]),
    .o_rd_data (o_link_rd_data)
  );

  assign o_age_arrive_valid    = c4_write_r;
  assign o_age_arrive_ctx      = c4_op_r.ctx;
  assign o_age_arrive_in_order = c4_in_order_r;
  assign o_age_arrive_stamp    = c4_op_r.link.stamp;

  assign o_age_load_valid      = (c4_op_r.kind == OP_LOAD);
  assign o_age_load_ctx        = c4_op_r.ctx;
  assign o_age_load_from_ready = from_ready_r[c4_op_r.entry];

  // The ready decision joins what the walker saw with arrivals it did not
  assign o_age_store_valid   = store_now;
  assign o_age_store_ctx     = entry_ctx_r[store_entry];
  assign o_age_store_requeue = !is_flush(entry_turn_r[store_entry]) &&
                               (scan_ready_r[store_entry] || abs_ready_r[store_entry]);
  assign o_age_store_held    = !is_flush(entry_turn_r[store_entry]) &&
                               (scan_held_r[store_entry] || abs_since_r[store_entry]);
  assign o_age_store_oldest  = scan_held_r[store_entry] ? scan_oldest_r[store_entry] :
                                                          abs_stamp_r[store_entry];

  // ---------------------------------------------------------------------------
  // Entry records
  // ---------------------------------------------------------------------------

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    localparam logic [ENTRY_W-1:0] ID = ENTRY_W'($unsigned(entry));

    logic    walked;
    logic    in_flight;
    logic    written_back;
    logic    absorbed;
    logic    loaded;
    record_t rec_nxt;

    assign walked       = walking && (walk_ptr_r == ID);
    assign in_flight    = walked && i_own_walking;
    assign written_back = i_own_valid && !i_own_walking && (i_own_entry == ID);
    assign absorbed     = absorb && (c4_owner_r == ID);
    assign loaded       = (c3_op_r.kind == OP_LOAD) && (c3_op_r.entry == ID);

    // The walker's copy comes back the cycle after the turn ends, and an
    // arrival of that cycle is appended to it here. A load never meets the
    // other two, so every field picks one of four words through a single
    // AND-OR.
    logic keep;

    assign keep = !(written_back || loaded);

    always_comb begin
      rec_nxt.rel_seq = ({SEQ_W{keep}} & rec_r[entry].rel_seq) |
                        ({SEQ_W{written_back}} & i_own_rel_seq) |
                        ({SEQ_W{loaded}} & c3_rec.rel_seq);
      for (int unsigned list = 0; list < LISTS; list++) begin
        logic base_busy;
        logic append;
        logic new_head;
        base_busy = written_back ? i_own_lists[list].busy : rec_r[entry].lists[list].busy;
        append    = absorbed && (c4_op_r.list == LINK_W'(list));
        new_head  = append && !base_busy;

        rec_nxt.lists[list].busy = loaded ? c3_rec.lists[list].busy : (base_busy || append);

        rec_nxt.lists[list].head = link_t'(
          ({LINK_BITS{keep && !new_head}} & LINK_BITS'(rec_r[entry].lists[list].head)) |
          ({LINK_BITS{written_back && !new_head}} & LINK_BITS'(i_own_lists[list].head)) |
          ({LINK_BITS{new_head}} & LINK_BITS'(c4_op_r.link)) |
          ({LINK_BITS{loaded}} & LINK_BITS'(c3_rec.lists[list].head)));

        rec_nxt.lists[list].tail =
          ({SLOT_W{keep && !append}} & rec_r[entry].lists[list].tail) |
          ({SLOT_W{written_back && !append}} & i_own_lists[list].tail) |
          ({SLOT_W{append}} & c4_op_r.link.location.slot) |
          ({SLOT_W{loaded}} & c3_rec.lists[list].tail);
      end
    end

    always_ff @(posedge i_clk) begin
      rec_r[entry] <= rec_nxt;
    end

    // Arrivals after the walker's last look decide the write-back. The
    // release point after this cycle is one of three values the walker
    // holds in registers.
    logic ended;
    logic seq_moved;
    logic next_needed;

    assign ended     = walked && i_end_valid;
    assign seq_moved = in_flight && (i_advance || i_jump);

    always_comb begin
      if (in_flight) begin
        next_needed = i_jump    ? (c4_op_r.link.seq == i_own_rel_jump) :
                      i_advance ? (c4_op_r.link.seq == i_own_rel_plus) :
                                  (c4_op_r.link.seq == i_own_rel_seq);
      end else begin
        next_needed = (c4_op_r.link.seq == rec_nxt.rel_seq);
      end
    end

    always_ff @(posedge i_clk) begin
      if (loaded) begin
        abs_ready_r[entry] <= 1'b0;
        abs_since_r[entry] <= 1'b0;
      end else begin
        abs_ready_r[entry] <= (abs_ready_r[entry] && !seq_moved) || (absorbed && next_needed);
        if (ended) begin
          abs_since_r[entry] <= absorbed;
          abs_stamp_r[entry] <= c4_op_r.link.stamp;
        end else if (absorbed && !abs_since_r[entry]) begin
          abs_since_r[entry] <= 1'b1;
          abs_stamp_r[entry] <= c4_op_r.link.stamp;
        end
      end
      if (i_scan_valid && (i_scan_entry == ID)) begin
        scan_held_r[entry]   <= i_scan_held;
        scan_oldest_r[entry] <= i_scan_oldest;
        scan_ready_r[entry]  <= i_scan_ready;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry states
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        state_r[entry] <= ENTRY_FREE;
      end
      alloc_ptr_r <= '0;
      walk_ptr_r  <= '0;
    end else begin
      if (load_issue) begin
        state_r[alloc_ptr_r] <= ENTRY_LOAD;
        alloc_ptr_r          <= next_entry(alloc_ptr_r);
      end
      if (c3_op_r.kind == OP_LOAD) begin
        state_r[c3_op_r.entry] <= ENTRY_OWN;
      end
      if (walking && i_end_valid) begin
        state_r[walk_ptr_r] <= ENTRY_SCAN;
        walk_ptr_r          <= next_entry(walk_ptr_r);
      end
      if (i_scan_valid) begin
        state_r[i_scan_entry] <= ENTRY_STORE;
      end
      if (store_now) begin
        state_r[store_entry] <= ENTRY_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_issue) begin
      entry_ctx_r[alloc_ptr_r]  <= load_ctx;
      entry_turn_r[alloc_ptr_r] <= load_turn;
      from_ready_r[alloc_ptr_r] <= (load_turn == TURN_NORMAL);
    end
  end

  // ---------------------------------------------------------------------------
  // Walker view and queries
  // ---------------------------------------------------------------------------

  assign o_walk_valid   = walking;
  assign o_walk_entry   = walk_ptr_r;
  assign o_walk_ctx     = entry_ctx_r[walk_ptr_r];
  assign o_walk_turn    = entry_turn_r[walk_ptr_r];
  assign o_walk_lists   = rec_r[walk_ptr_r].lists;
  assign o_walk_rel_seq = rec_r[walk_ptr_r].rel_seq;

  // The walker reads whether others wait a cycle late, which only delays a
  // quota end by that cycle
  logic others_waiting;
  logic others_waiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      others_waiting_r <= 1'b0;
    end else begin
      others_waiting_r <= others_waiting;
    end
  end

  assign o_others_waiting = others_waiting_r;

  always_comb begin
    others_waiting = i_flush_valid || i_expired_valid || i_ready_valid;
    o_query_owned  = 1'b0;
    o_busy_dev     = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if ((ENTRY_W'(entry) != walk_ptr_r) &&
          ((state_r[entry] == ENTRY_LOAD) || (state_r[entry] == ENTRY_OWN))) begin
        others_waiting = 1'b1;
      end
      if (owning(state_r[entry]) && (entry_ctx_r[entry] == i_query_ctx)) begin
        o_query_owned = 1'b1;
      end
      if ((state_r[entry] != ENTRY_FREE) && is_flush(entry_turn_r[entry]) &&
          (entry_ctx_r[entry][TC_W+:DEV_INDEX_W] == i_busy_dev[DEV_INDEX_W-1:0])) begin
        o_busy_dev = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  int owner_count;

  always_comb begin
    owner_count = 0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (owning(state_r[entry]) && (entry_ctx_r[entry] == c3_op_r.ctx)) begin
        owner_count++;
      end
    end
  end

  a_owner_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c3_op_r.kind != OP_NONE) |-> (owner_count <= 1))
  else $error("pk_reo_ctx: context owned by two entries");

  a_load_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_issue |-> (state_r[alloc_ptr_r] == ENTRY_FREE))
  else $error("pk_reo_ctx: load into a busy entry");

  a_walker_on_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_end_valid || i_advance || i_jump) |-> walking)
  else $error("pk_reo_ctx: walker update without a walked entry");

  a_write_back_scanning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_own_valid && !i_own_walking) |-> (state_r[i_own_entry] == ENTRY_SCAN))
  else $error("pk_reo_ctx: walker write-back for an entry not scanning");

  a_scan_on_scanning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scan_valid |-> (state_r[i_scan_entry] == ENTRY_SCAN))
  else $error("pk_reo_ctx: scan result for an entry not scanning");

  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c3_op_r.kind == OP_LOAD) |->
    !((absorb && (c4_owner_r == c3_op_r.entry)) ||
      (i_own_valid && !i_own_walking && (i_own_entry == c3_op_r.entry))))
  else $error("pk_reo_ctx: entry load met a write-back or an arrival");

  a_no_store_with_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    store_now |-> !(c4_op_r.kind == OP_ARRIVAL))
  else $error("pk_reo_ctx: write-back met an arrival");
`endif

endmodule

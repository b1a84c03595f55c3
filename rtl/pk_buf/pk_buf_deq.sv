// =============================================================================
// pk_buf_deq.sv : burst dequeue engine over the VOQ lists
// =============================================================================

module pk_buf_deq
  import pk_pkg::*;
#(
  parameter  build_t      BUILD       = BUILD_DEFAULT,
  parameter  int unsigned PQ_DEPTH    = 16,
  localparam int unsigned VOQS        = BUILD.voqs,
  localparam int unsigned DESCS       = BUILD.descriptors,
  localparam int unsigned PAGES       = BUILD.buf_pages,
  localparam int unsigned DEVICES     = BUILD.devices,
  localparam int unsigned VOQ_ADDR_W  = $clog2(VOQS),
  localparam int unsigned DESC_ADDR_W = $clog2(DESCS),
  localparam int unsigned PAGE_ADDR_W = $clog2(PAGES),
  localparam int unsigned COUNT_W     = DESC_ADDR_W + 1,
  localparam int unsigned COST_W      = LEN_W + 1,
  localparam int unsigned LIST_LINK_W = DESC_ADDR_W + COST_W + PKT_CELLS_W,
  localparam int unsigned HEAD_W      = LIST_LINK_W + 1,
  localparam int unsigned ENQ_VIEW_W  = COUNT_W + 2 * LIST_LINK_W,
  localparam int unsigned RECORD_W    = PAGE_ADDR_W + LEN_W + PORT_W + PKT_PAGES_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_init_done,

  // Bursts from pk_voq and their reports
  input  logic       i_burst_valid,
  output logic       o_burst_ready,
  input  burst_t     i_burst,
  output logic       o_rpt_valid,
  output burst_rpt_t o_rpt,

  // Enqueue-side writes: list state and links
  input logic                   i_list_wr_valid,
  input logic [ VOQ_ADDR_W-1:0] i_list_wr_voq,
  input logic [ ENQ_VIEW_W-1:0] i_list_wr_data,
  input logic                   i_link_wr_valid,
  input logic [DESC_ADDR_W-1:0] i_link_wr_desc,
  input logic [LIST_LINK_W-1:0] i_link_wr_data,

  // VOQ view reads when a burst is accepted
  output logic                              o_view_rd_en,
  output logic [VOQ_ADDR_W-1:0]             o_view_rd_voq,
  input  logic [   COUNT_W-1:0]             i_view_deq_rd_data,
  input  logic [           1:0][HEAD_W-1:0] i_view_head_rd_data,
  input  logic [ENQ_VIEW_W-1:0]             i_view_list_rd_data,

  // View writes
  output logic                  o_deq_wr_valid,
  output logic [VOQ_ADDR_W-1:0] o_deq_wr_voq,
  output logic [   COUNT_W-1:0] o_deq_wr_count,
  output logic [           1:0] o_head_wr_valid,
  output logic [VOQ_ADDR_W-1:0] o_head_wr_voq,
  output logic [    HEAD_W-1:0] o_head_wr_data,

  // Descriptor reads and frees
  output logic                   o_desc_rd_en,
  output logic [DESC_ADDR_W-1:0] o_desc_rd_addr,
  input  logic [   RECORD_W-1:0] i_record_rd_data,
  input  logic [LIST_LINK_W-1:0] i_link_rd_data,
  output logic                   o_desc_free_valid,
  output logic [DESC_ADDR_W-1:0] o_desc_free,

  // Popped packets to the reader
  output logic                o_pkt_valid,
  output logic [   VOQ_W-1:0] o_pkt_voq,
  output logic [RECORD_W-1:0] o_pkt_record,
  output logic                o_pkt_flush,
  output logic                o_pkt_burst_end,
  output logic [   DEV_W-1:0] o_pkt_dst_dev,
  output logic [  PORT_W-1:0] o_pkt_dst_port,
  output logic [VOQ_GEN_W-1:0] o_pkt_gen,
  output logic [   POOL_W-1:0] o_pkt_pool,
  output logic [PKT_CELLS_W-1:0] o_pkt_cells,
  input  logic                i_pkt_release,

  // Cell pools of pk_ftx
  input  logic      [  DEVICES-1:0][     POOL_W-1:0] i_dev_pool,
  input  logic      [MAX_POOLS-1:0]                  i_pool_live,
  input  logic      [MAX_POOLS-1:0][            1:0] i_pool_free,
  input  logic                                       i_pool_ret_valid,
  input  pool_ret_t                                  i_pool_ret,
  output logic      [MAX_POOLS-1:0]                  o_pool_open,
  output logic      [MAX_POOLS-1:0]                  o_pool_idle,
  output logic      [MAX_POOLS-1:0][POOL_ROOM_W-1:0] o_pool_room,
  output logic      [MAX_POOLS-1:0]                  o_pool_owner_valid,
  output logic      [MAX_POOLS-1:0][      DEV_W-1:0] o_pool_owner,

  // Peer resets
  input logic             i_peer_reset_valid,
  input logic [DEV_W-1:0] i_peer_reset_dev
);

  // Bursts accepted ahead of the active one. Four cover the path from the
  // accept to the first pop, so one-packet bursts follow each other.
  localparam int unsigned NEXT_DEPTH = 4;
  localparam int unsigned NEXT_W     = $clog2(NEXT_DEPTH + 1);
  localparam int unsigned PQ_W       = $clog2(PQ_DEPTH + 1);
  localparam int unsigned RPT_PKTS_W = 16;
  localparam int unsigned DEV_AW     = $clog2(DEVICES);

  // ---------------------------------------------------------------------------
  // Local types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [DESC_ADDR_W-1:0] desc;
    logic [COST_W-1:0]      cost;
    logic [PKT_CELLS_W-1:0] cells;
  } link_t;

  // Head of a sub-list after its last pop. Valid is clear when the next
  // element had not been linked, and is then the sub-list's first.
  typedef struct packed {
    link_t link;
    logic  valid;
  } head_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    link_t [1:0]        first;
  } enq_view_t;

  // The list of one VOQ as the engine sees it
  typedef struct packed {
    logic [COUNT_W-1:0] deq;
    head_t [1:0]        head;
    logic [COUNT_W-1:0] enq;
    link_t [1:0]        first;
  } view_t;

  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] first_page;
    logic [LEN_W-1:0]       length;
    logic [PORT_W-1:0]      src_port;
    logic [PKT_PAGES_W-1:0] pages;
    logic                   mc;
  } record_t;

  typedef struct packed {
    logic [VOQ_ADDR_W-1:0] voq;
    logic signed [BAL_W:0] bal_m1;    // balance minus one
    logic                  flush;
    logic [DEV_W-1:0]      dst_dev;
    logic [PORT_W-1:0]     dst_port;
    logic [VOQ_GEN_W-1:0]  gen;
    logic                  stale;     // destination reset since the burst started
    logic [POOL_W-1:0]     pool;
    logic                  right;     // a packet may overdraw the balance
  } info_t;

  // Every write to view state in one cycle
  typedef struct packed {
    logic                  list_valid;
    logic [VOQ_ADDR_W-1:0] list_voq;
    enq_view_t             list;
    logic                  deq_valid;
    logic [VOQ_ADDR_W-1:0] deq_voq;
    logic [COUNT_W-1:0]    deq;
    logic                  head_valid;
    logic [VOQ_ADDR_W-1:0] head_voq;
    logic                  head_sub;
    head_t                 head;
  } events_t;

  // Writes seen between a view read and its data
  typedef struct packed {
    logic               deq_held;
    logic [COUNT_W-1:0] deq;
    logic [1:0]         head_held;
    head_t [1:0]        head;
    logic               list_held;
    enq_view_t          list;
  } held_t;

  typedef struct packed {
    logic [VOQ_ADDR_W-1:0] voq;
    logic                  sub;
    logic [COUNT_W-1:0]    deq;          // dequeue count after this pop
    logic [COUNT_W-1:0]    enq;          // enqueue count seen so far
    link_t                 link;
    logic                  linked;
    logic [1:0]            forward_hit;
    link_t [1:0]           forward;
    logic                  finish;
    logic                  empty;
    logic                  flush;
    logic [DEV_W-1:0]      dst_dev;
    logic [PORT_W-1:0]     dst_port;
    logic [VOQ_GEN_W-1:0]  gen;
    logic [POOL_W-1:0]     pool;
    logic [PKT_CELLS_W-1:0] cells;
    logic                  unfit;
  } op_t;

  // ---------------------------------------------------------------------------
  // View update functions
  // ---------------------------------------------------------------------------

  function automatic held_t hold_events(held_t held, logic [VOQ_ADDR_W-1:0] voq, events_t writes);
    held_t result;
    result = held;
    if (writes.list_valid && (writes.list_voq == voq)) begin
      result.list_held = 1'b1;
      result.list      = writes.list;
    end
    if (writes.deq_valid && (writes.deq_voq == voq)) begin
      result.deq_held = 1'b1;
      result.deq      = writes.deq;
    end
    if (writes.head_valid && (writes.head_voq == voq)) begin
      result.head_held[writes.head_sub] = 1'b1;
      result.head[writes.head_sub]      = writes.head;
    end
    return result;
  endfunction

  function automatic view_t merge_held(view_t view, held_t held);
    view_t result;
    result = view;
    if (held.deq_held) begin
      result.deq = held.deq;
    end
    for (int half = 0; half < 2; half++) begin
      if (held.head_held[half]) begin
        result.head[half] = held.head[half];
      end
    end
    if (held.list_held) begin
      result.enq   = held.list.count;
      result.first = held.list.first;
    end
    return result;
  endfunction

  function automatic view_t apply_events(view_t view, logic [VOQ_ADDR_W-1:0] voq, events_t writes);
    held_t held;
    held = hold_events('0, voq, writes);
    return merge_held(view, held);
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline registers and this cycle's view writes
  // ---------------------------------------------------------------------------

  // Stage A pops, stage B writes the dequeue count, stage C has the
  // descriptor and its link, and stage D writes the new sub-list head.
  logic                       b_pop_r;
  logic                       b_mark_r;
  op_t                        b_r;
  logic                       c_pop_r;
  logic                       c_mark_r;
  // verilator lint_off UNUSEDSIGNAL
  // Stage C has no use for the counts, which served the link check
  op_t                        c_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                       d_head_valid_r;
  logic      [VOQ_ADDR_W-1:0] d_head_voq_r;
  logic                       d_head_sub_r;
  head_t                      d_head_r;

  head_t                      c_head;
  link_t                      c_next;
  events_t                    events;
  events_t                    late_events;
  enq_view_t                  list_event;
  enq_view_t                  list_read;

  assign list_event = enq_view_t'(i_list_wr_data);
  assign list_read  = enq_view_t'(i_view_list_rd_data);

  always_comb begin
    if (c_r.forward_hit[1]) begin
      c_next = c_r.forward[1];
    end else if (c_r.forward_hit[0]) begin
      c_next = c_r.forward[0];
    end else begin
      c_next = link_t'(i_link_rd_data);
    end
    c_head                 = '{link: c_next, valid: c_r.linked};

    events                 = '0;
    events.list_valid      = i_list_wr_valid;
    events.list_voq        = i_list_wr_voq;
    events.list            = list_event;
    events.deq_valid       = b_pop_r;
    events.deq_voq         = b_r.voq;
    events.deq             = b_r.deq;
    events.head_valid      = c_pop_r;
    events.head_voq        = c_r.voq;
    events.head_sub        = c_r.sub;
    events.head            = c_head;

    // The head write of stage D carries the previous cycle's return, which
    // a view read in this cycle does not see yet.
    late_events            = '0;
    late_events.head_valid = d_head_valid_r;
    late_events.head_voq   = d_head_voq_r;
    late_events.head_sub   = d_head_sub_r;
    late_events.head       = d_head_r;
  end

  // ---------------------------------------------------------------------------
  // Peer generations
  // ---------------------------------------------------------------------------

  // The same count as pk_voq's, so a burst's tag equals its device's
  // generation here until the device's next reset
  logic                              peer_reset;
  logic [DEVICES-1:0][VOQ_GEN_W-1:0] gen_r;

  assign peer_reset = i_peer_reset_valid && ({1'b0, i_peer_reset_dev} < (DEV_W + 1)'(DEVICES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
    end else if (peer_reset) begin
      gen_r[i_peer_reset_dev[DEV_AW-1:0]] <= gen_r[i_peer_reset_dev[DEV_AW-1:0]] + 1'b1;
    end
  end

  // A burst of a device reset in this cycle pops nothing from the next one.
  // Flushes pop on, since their packets produce no beats.
  function automatic info_t mark_reset(info_t info);
    info_t result;
    result = info;
    if (peer_reset && !info.flush
        && (info.dst_dev[DEV_AW-1:0] == i_peer_reset_dev[DEV_AW-1:0])) begin
      result.stale = 1'b1;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Cell pools
  // ---------------------------------------------------------------------------

  // A packet is popped only while its pool in pk_ftx has room for all the
  // cells it can make, and the room is taken at the pop. The placement, the
  // pool state and the returns enter through one register each.
  localparam int unsigned POOL_CODES = 2 ** POOL_W;
  localparam int unsigned POOLS      = cell_pools(BUILD);

  // A burst reserves at most 22 cells (twice pk_ftx's skew bound K) of a link
  // pool, besides a first packet that is larger. pk_ftx holds a device that
  // moves between links until its old link is within K cells of the new one,
  // and a pool filled by one burst would make that hold idle the new link.
  localparam int unsigned LINK_BURST_CELLS = 22;

  // Side queues of single links, which the mesh build does not have
  function automatic logic is_link_pool(logic [POOL_W-1:0] pool);
    return int'(pool) > int'(BUILD.groups) && int'(pool) < int'(POOLS);
  endfunction

  logic [    DEVICES-1:0][     POOL_W-1:0] dev_pool_r;
  logic [ POOL_CODES-1:0]                  live_r;
  logic [  MAX_POOLS-1:0][            1:0] free_r;
  logic                                    ret_valid_r;
  pool_ret_t                               ret_r;
  logic [ POOL_CODES-1:0][POOL_ROOM_W-1:0] room_r;
  logic [ POOL_CODES-1:0][POOL_ROOM_W-1:0] room_nxt;
  logic [POOL_ROOM_W-1:0]                  act_room_r;
  logic                                    act_ok_r;
  logic                                    act_turn_r;
  logic                                    act_first_r;
  logic                                    act_link_r;
  logic [POOL_ROOM_W-1:0]                  act_budget_r;
  logic [  MAX_POOLS-1:0]                  open_r;
  logic [  MAX_POOLS-1:0]                  idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      free_r      <= '0;
      ret_valid_r <= 1'b0;
    end else begin
      live_r      <= POOL_CODES'(i_pool_live);
      free_r      <= i_pool_free;
      ret_valid_r <= i_pool_ret_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    dev_pool_r <= i_dev_pool;
    ret_r      <= i_pool_ret;
  end

  // ---------------------------------------------------------------------------
  // Burst accept and view fetch
  // ---------------------------------------------------------------------------

  logic               accept;
  logic  [NEXT_W-1:0] pending_r;
  logic               load;
  logic               bl1_valid_r;
  info_t              bl1_info_r;
  held_t              bl1_held_r;
  logic               bl2_valid_r;
  info_t              bl2_info_r;
  held_t              bl2_held_r;
  info_t              accept_info;
  view_t              stored_view;
  view_t              fetched_view;

  // o_burst_ready is a flop, loaded after the report with the next count
  assign accept        = i_burst_valid && o_burst_ready;
  assign o_view_rd_en  = accept;
  assign o_view_rd_voq = i_burst.voq[VOQ_ADDR_W-1:0];

  always_comb begin
    accept_info.voq = i_burst.voq[VOQ_ADDR_W-1:0];
    accept_info.bal_m1 = $signed({i_burst.balance[BAL_W-1], i_burst.balance}) - (BAL_W + 1)'(1);
    accept_info.flush = i_burst.flush;
    accept_info.dst_dev = i_burst.dst_dev;
    accept_info.dst_port = i_burst.dst_port;
    accept_info.gen = i_burst.gen;
    accept_info.pool = dev_pool_r[i_burst.dst_dev[DEV_AW-1:0]];
    accept_info.stale = 1'b0;
    accept_info.right = i_burst.right;

    stored_view.deq = i_view_deq_rd_data;
    stored_view.head[0] = head_t'(i_view_head_rd_data[0]);
    stored_view.head[1] = head_t'(i_view_head_rd_data[1]);
    stored_view.enq = list_read.count;
    stored_view.first = list_read.first;
    fetched_view = apply_events(merge_held(stored_view, bl2_held_r), bl2_info_r.voq, events);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bl1_valid_r <= 1'b0;
      bl2_valid_r <= 1'b0;
      pending_r   <= '0;
    end else begin
      bl1_valid_r <= accept;
      bl2_valid_r <= bl1_valid_r;
      pending_r   <= pending_r + NEXT_W'(accept) - NEXT_W'(load);
    end
  end

  // The tag is checked once, one cycle after the accept, when the
  // generations hold every reset up to the accept. Later resets mark it.
  info_t bl1_checked;

  always_comb begin
    bl1_checked = mark_reset(bl1_info_r);
    if (!bl1_info_r.flush && (bl1_info_r.gen != gen_r[bl1_info_r.dst_dev[DEV_AW-1:0]])) begin
      bl1_checked.stale = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    bl1_info_r <= accept_info;
    bl1_held_r <= hold_events(
        hold_events('0, accept_info.voq, late_events), accept_info.voq, events
    );
    bl2_info_r <= bl1_checked;
    bl2_held_r <= hold_events(bl1_held_r, bl1_info_r.voq, events);
  end

  // ---------------------------------------------------------------------------
  // Bursts waiting
  // ---------------------------------------------------------------------------

  // A shift queue with its head at slot 0. Every slot follows the view
  // writes of its VOQ, so a burst can start from it at any time.
  logic  [NEXT_DEPTH-1:0] slot_valid_r;
  info_t                  slot_info_r    [NEXT_DEPTH];
  view_t                  slot_view_r    [NEXT_DEPTH];
  view_t                  slot_view_upd  [NEXT_DEPTH];
  logic  [NEXT_DEPTH-1:0] slot_valid_nxt;
  info_t                  slot_info_nxt  [NEXT_DEPTH];
  view_t                  slot_view_nxt  [NEXT_DEPTH];
  logic  [    NEXT_W-1:0] slot_count_r;
  logic  [    NEXT_W-1:0] insert_index;

  always_comb begin
    for (int unsigned slot = 0; slot < NEXT_DEPTH; slot++) begin
      slot_view_upd[slot] = apply_events(slot_view_r[slot], slot_info_r[slot].voq, events);
    end

    for (int unsigned slot = 0; slot < NEXT_DEPTH; slot++) begin
      if (load) begin
        if (slot + 1 < NEXT_DEPTH) begin
          slot_valid_nxt[slot] = slot_valid_r[slot+1];
          slot_info_nxt[slot]  = mark_reset(slot_info_r[slot+1]);
          slot_view_nxt[slot]  = slot_view_upd[slot+1];
        end else begin
          slot_valid_nxt[slot] = 1'b0;
          slot_info_nxt[slot]  = slot_info_r[slot];
          slot_view_nxt[slot]  = slot_view_upd[slot];
        end
      end else begin
        slot_valid_nxt[slot] = slot_valid_r[slot];
        slot_info_nxt[slot]  = mark_reset(slot_info_r[slot]);
        slot_view_nxt[slot]  = slot_view_upd[slot];
      end
    end

    insert_index = slot_count_r - NEXT_W'(load);
    if (bl2_valid_r) begin
      for (int unsigned slot = 0; slot < NEXT_DEPTH; slot++) begin
        if (insert_index == NEXT_W'(slot)) begin
          slot_valid_nxt[slot] = 1'b1;
          slot_info_nxt[slot]  = mark_reset(bl2_info_r);
          slot_view_nxt[slot]  = fetched_view;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_count_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
      slot_count_r <= slot_count_r - NEXT_W'(load) + NEXT_W'(bl2_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    slot_info_r <= slot_info_nxt;
    slot_view_r <= slot_view_nxt;
  end

  // ---------------------------------------------------------------------------
  // Popper
  // ---------------------------------------------------------------------------

  // Pops alternate between the two sub-lists, so the link of element m is
  // back from the table exactly when element m + 2 is due. A return of
  // this cycle for the active VOQ is used directly.
  logic                      active_r;
  info_t                     act_info_r;
  view_t                     act_view_r;
  logic        [   PQ_W-1:0] pq_slots_r;

  logic        [        1:0] ret_hit;
  logic                      sub;
  logic                      exists;
  link_t                     head_link;
  logic                      balance_ok;
  logic                      big;
  logic                      fit_ret;
  logic                      fit_held;
  logic                      fit_ok;
  logic                      unfit;
  logic                      pop;
  logic signed [    BAL_W:0] bal_after_ret;
  logic signed [    BAL_W:0] bal_after_held;
  logic signed [    BAL_W:0] bal_after;
  logic                      list_hit;
  logic        [COUNT_W-1:0] enq_next;
  logic        [COUNT_W-1:0] deq_next;
  logic                      more;
  logic                      finish;
  logic                      carry;
  view_t                     view_upd;
  info_t                     info_upd;
  link_t                     held_link;
  logic [PKT_CELLS_W-1:0]    cells_ret;
  logic [PKT_CELLS_W-1:0]    cells_held;
  logic [PKT_CELLS_W-1:0]    head_cells;
  logic                      room_ok;
  logic                      fits_ret;
  logic                      fits_held;
  logic                      open_start;
  logic                      budget_ret;
  logic                      budget_held;
  logic                      link_ok_ret;
  logic                      link_ok_held;
  logic                      keep;
  logic                      ended_short;
  logic                      short_tail;
  logic                      first_short;
  logic                      take;

  always_comb begin
    for (int head = 0; head < 2; head++) begin
      ret_hit[head] = c_pop_r && (c_r.voq == act_info_r.voq) && (c_r.sub == head[0]);
    end

    sub            = act_view_r.deq[0];
    exists         = (act_view_r.enq != act_view_r.deq);
    held_link      = act_view_r.head[sub].valid ? act_view_r.head[sub].link : act_view_r.first[sub];
    head_link      = ret_hit[sub] ? c_next : held_link;

    // Both candidate costs are subtracted at once to keep the mux after the
    // adder
    bal_after_ret  = act_info_r.bal_m1 - $signed((BAL_W + 1)'(c_next.cost));
    bal_after_held = act_info_r.bal_m1 - $signed((BAL_W + 1)'(held_link.cost));
    bal_after      = ret_hit[sub] ? bal_after_ret : bal_after_held;

    balance_ok     = !act_info_r.stale && (act_info_r.flush || !act_info_r.bal_m1[BAL_W]);

    // Without the right a packet must cost less than the balance, which is
    // a compare of its cost with the low bits of the balance less one. It
    // sits beside the room compare, from flops and the returned link.
    big            = !act_info_r.bal_m1[BAL_W] && (|act_info_r.bal_m1[BAL_W-1:COST_W]);
    fit_ret        = c_next.cost <= act_info_r.bal_m1[COST_W-1:0];
    fit_held       = held_link.cost <= act_info_r.bal_m1[COST_W-1:0];
    fit_ok         = act_info_r.flush || act_info_r.right || big || (ret_hit[sub] ? fit_ret : fit_held);
    unfit          = active_r && exists && balance_ok && !fit_ok;

    // A burst starts only while its pool takes bursts, is still its
    // device's and has room for the first packet, and no other device holds
    // the pool's turn. Each pop needs room for its own packet, compared for
    // both candidate heads like the balance. The room shrinks only at a pop,
    // so a burst that stops short of room does so in the cycle after its
    // last pop, and that packet, still in stage B, takes the burst end. A
    // pool that stops taking bursts ends a running one at its next pop.
    cells_ret      = c_next.cells;
    cells_held     = held_link.cells;
    head_cells     = ret_hit[sub] ? cells_ret : cells_held;
    fits_ret       = POOL_ROOM_W'(cells_ret) <= act_room_r;
    fits_held      = POOL_ROOM_W'(cells_held) <= act_room_r;

    // On a link pool the first pop waits for the pool to be open, and every
    // later one must also fit the burst's budget. Both stops take the same
    // paths as a stop on room.
    open_start     = act_room_r >= POOL_ROOM_W'(PKT_CELLS_MAX);
    budget_ret     = POOL_ROOM_W'(cells_ret) <= act_budget_r;
    budget_held    = POOL_ROOM_W'(cells_held) <= act_budget_r;
    link_ok_ret    = !act_link_r || (act_first_r ? open_start : budget_ret);
    link_ok_held   = !act_link_r || (act_first_r ? open_start : budget_held);

    keep           = act_info_r.flush || act_ok_r;
    room_ok        = act_info_r.flush || ((!act_first_r || (act_ok_r && act_turn_r))
                                          && (ret_hit[sub] ? fits_ret && link_ok_ret
                                                           : fits_held && link_ok_held));

    pop            = active_r && exists && balance_ok && fit_ok && room_ok && (pq_slots_r != '0);
    take           = pop && !act_info_r.flush;
    short_tail     = !pop && active_r && exists && balance_ok && !(room_ok && fit_ok) && !act_first_r;
    first_short    = !pop && active_r && exists && balance_ok && fit_ok && !act_info_r.flush && act_first_r
                     && act_ok_r && act_turn_r && !room_ok;

    list_hit       = i_list_wr_valid && (i_list_wr_voq == act_info_r.voq);
    enq_next       = list_hit ? list_event.count : act_view_r.enq;
    deq_next       = act_view_r.deq + 1'b1;
    more           = (enq_next != deq_next);

    if (pop) begin
      finish = !(more && (act_info_r.flush || !bal_after[BAL_W]) && keep);
      ended_short  = more && !act_info_r.flush && !bal_after[BAL_W] && !keep;
    end else begin
      finish = active_r && !(exists && balance_ok && fit_ok && room_ok);
      ended_short  = active_r && exists && balance_ok && fit_ok && !room_ok;
    end

    view_upd = act_view_r;
    if (pop) begin
      view_upd.deq = deq_next;
    end
    for (int head = 0; head < 2; head++) begin
      if (ret_hit[head]) begin
        view_upd.head[head] = c_head;
      end
    end
    if (list_hit) begin
      view_upd.enq   = list_event.count;
      view_upd.first = list_event.first;
    end

    info_upd = act_info_r;
    if (pop) begin
      info_upd.bal_m1 = bal_after;
    end

    // A burst of the VOQ that is finishing continues from the live view,
    // because the slot's copy lags the last pops by up to two cycles.
    load  = (finish || !active_r) && slot_valid_r[0];
    carry = active_r && (slot_info_r[0].voq == act_info_r.voq);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      pq_slots_r <= PQ_W'(PQ_DEPTH);
    end else begin
      active_r   <= load || (active_r && !finish);
      pq_slots_r <= pq_slots_r - PQ_W'(pop) + PQ_W'(i_pkt_release);
    end
  end

  // Room of every pool after this cycle's returns, then after its pop. The
  // room, liveness and turn of the next active burst are selected from flops
  // for the active and the waiting burst alike, and the pop and the load
  // come last, because both arrive late from the pop decision.
  logic [ POOL_CODES-1:0][POOL_ROOM_W-1:0] room_base;
  logic [POOL_ROOM_W-1:0]                  act_base;
  logic [POOL_ROOM_W-1:0]                  slot_base;
  logic                                    same_pool;
  logic [POOL_ROOM_W-1:0]                  room_stay;
  logic [POOL_ROOM_W-1:0]                  room_load;
  logic                                    ok_stay;
  logic                                    ok_load;

  always_comb begin
    for (int unsigned p = 0; p < POOL_CODES; p++) begin
      room_base[p] = room_r[p];
      if (p < MAX_POOLS) begin
        room_base[p] = room_base[p] + POOL_ROOM_W'(free_r[p]);
      end
      if (ret_valid_r && ret_r.pool == POOL_W'(p)) begin
        room_base[p] = room_base[p] + POOL_ROOM_W'(ret_r.cells);
      end
      room_nxt[p] = room_base[p];
      if (take && act_info_r.pool == POOL_W'(p)) begin
        room_nxt[p] = room_base[p] - POOL_ROOM_W'(head_cells);
      end
    end

    act_base = room_base[act_info_r.pool];
    slot_base = room_base[slot_info_r[0].pool];
    same_pool = slot_info_r[0].pool == act_info_r.pool;
    room_stay = take ? act_base - POOL_ROOM_W'(head_cells) : act_base;
    room_load = (take && same_pool) ? slot_base - POOL_ROOM_W'(head_cells) : slot_base;
    ok_stay   = live_r[act_info_r.pool]
                && dev_pool_r[act_info_r.dst_dev[DEV_AW-1:0]] == act_info_r.pool;
    ok_load   = live_r[slot_info_r[0].pool]
                && dev_pool_r[slot_info_r[0].dst_dev[DEV_AW-1:0]] == slot_info_r[0].pool;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < POOL_CODES; p++) begin
        room_r[p] <= POOL_ROOM_W'(pool_cells(BUILD, p));
      end
      act_room_r  <= '0;
      act_ok_r    <= 1'b0;
      act_first_r <= 1'b1;
      act_link_r  <= 1'b0;
      open_r      <= '0;
      idle_r      <= '0;
    end else begin
      room_r      <= room_nxt;
      act_room_r  <= load ? room_load : room_stay;
      act_ok_r    <= load ? ok_load : ok_stay;
      act_first_r <= load || (act_first_r && !pop);
      act_link_r  <= load ? is_link_pool(slot_info_r[0].pool) : act_link_r;
      for (int unsigned p = 0; p < MAX_POOLS; p++) begin
        open_r[p] <= p < POOLS && room_nxt[p] >= POOL_ROOM_W'(PKT_CELLS_MAX);
        idle_r[p] <= p < POOLS && room_nxt[p] == POOL_ROOM_W'(pool_cells(BUILD, p));
      end
    end
  end

  // Burst budget. A first packet larger than the budget empties it.
  always_ff @(posedge i_clk) begin
    if (load) begin
      act_budget_r <= POOL_ROOM_W'(LINK_BURST_CELLS);
    end else if (take) begin
      act_budget_r <= (POOL_ROOM_W'(head_cells) > act_budget_r) ? '0
                                                                 : act_budget_r - POOL_ROOM_W'(head_cells);
    end
  end

  // Turns. A burst that finds no room for its first packet makes its device
  // the pool's owner, if the pool has none. Until the owner gives up its
  // claim, no other device's burst may start on the pool, so the room grows
  // until the owner's packet fits, however small the packets of the others
  // are. TURN_CYCLES is only a last resort, counted while the pool is open,
  // because a link pool can take longer than that to regain a largest
  // packet's room.
  localparam int unsigned TURN_CYCLES = 512;
  localparam int unsigned TURN_W = $clog2(TURN_CYCLES + 1);

  logic [POOL_CODES-1:0]             owner_valid_r;
  logic [POOL_CODES-1:0][DEV_AW-1:0] owner_r;
  logic [POOL_CODES-1:0][TURN_W-1:0] turn_age_r;
  logic [POOL_CODES-1:0]             turn_end;
  logic [POOL_CODES-1:0]             turn_held;
  logic [POOL_CODES-1:0]             turn_claim;
  logic [POOL_CODES-1:0]             turn_open;
  logic                              turn_stay;
  logic                              turn_load;

  // End events, registered. The active burst reports its device once, at
  // its first pop or when it ends without one for a reason other than room
  // (empty list, no balance, stale generation, pool dead or left).
  logic                              act_end_valid_r;
  logic [    DEV_AW-1:0]             act_end_dev_r;
  logic                              reset_end_valid_r;
  logic [    DEV_AW-1:0]             reset_end_dev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_end_valid_r   <= 1'b0;
      reset_end_valid_r <= 1'b0;
    end else begin
      act_end_valid_r   <= active_r && act_first_r && !act_info_r.flush
                           && (take || !exists || !balance_ok || !fit_ok || !act_ok_r);
      reset_end_valid_r <= peer_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    act_end_dev_r   <= act_info_r.dst_dev[DEV_AW-1:0];
    reset_end_dev_r <= i_peer_reset_dev[DEV_AW-1:0];
  end

  // Owner placement, one pool per cycle. An owner that pk_ftx has moved off
  // the pool may issue no burst for a long time, so the placement itself is
  // checked, and a pool that takes no bursts drops its turn. One device
  // select serves every pool at the cost of a round of the pools.
  logic [POOL_W-1:0] scan_r;
  logic              left_valid_r;
  logic [POOL_W-1:0] left_pool_r;
  logic [DEV_AW-1:0] left_dev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r       <= '0;
      left_valid_r <= 1'b0;
    end else begin
      scan_r <= (scan_r == POOL_W'(POOLS - 1)) ? '0 : scan_r + 1'b1;
      left_valid_r <= owner_valid_r[scan_r]
                      && (!live_r[scan_r] || dev_pool_r[owner_r[scan_r]] != scan_r);
    end
  end

  always_ff @(posedge i_clk) begin
    left_pool_r <= scan_r;
    left_dev_r  <= owner_r[scan_r];
  end

  // Turn ends. A flush of one of the owner's VOQs, or a burst of the owner
  // for another pool, counts one cycle after its acceptance.
  always_comb begin
    for (int unsigned p = 0; p < POOL_CODES; p++) begin
      turn_end[p]   = turn_age_r[p] == TURN_W'(TURN_CYCLES)
                      || (act_end_valid_r && owner_r[p] == act_end_dev_r)
                      || (reset_end_valid_r && owner_r[p] == reset_end_dev_r)
                      || (left_valid_r && left_pool_r == POOL_W'(p) && owner_r[p] == left_dev_r)
                      || (bl1_valid_r && owner_r[p] == bl1_info_r.dst_dev[DEV_AW-1:0]
                          && (bl1_info_r.flush || bl1_info_r.pool != POOL_W'(p)));
      turn_held[p] = owner_valid_r[p] && !turn_end[p];
      turn_claim[p] = first_short && act_info_r.pool == POOL_W'(p);
    end
    turn_open = POOL_CODES'(open_r);
    turn_stay = !turn_held[act_info_r.pool]
                || owner_r[act_info_r.pool] == act_info_r.dst_dev[DEV_AW-1:0];
    turn_load = !turn_held[slot_info_r[0].pool]
                || owner_r[slot_info_r[0].pool] == slot_info_r[0].dst_dev[DEV_AW-1:0];
  end

  // A refusal in the cycle a turn ends hands the turn to the refused device
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= '0;
      turn_age_r    <= '0;
      act_turn_r    <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < POOL_CODES; p++) begin
        if (turn_held[p]) begin
          turn_age_r[p] <= turn_age_r[p] + TURN_W'(turn_open[p]);
        end else if (turn_claim[p]) begin
          owner_valid_r[p] <= 1'b1;
          turn_age_r[p]    <= '0;
        end else begin
          owner_valid_r[p] <= 1'b0;
        end
      end
      act_turn_r <= load ? turn_load : turn_stay;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < POOL_CODES; p++) begin
      if (!turn_held[p] && turn_claim[p]) begin
        owner_r[p] <= act_info_r.dst_dev[DEV_AW-1:0];
      end
    end
  end

  assign o_pool_open = open_r;
  assign o_pool_idle = idle_r;

  always_comb begin
    for (int unsigned p = 0; p < MAX_POOLS; p++) begin
      o_pool_room[p]        = room_r[p];
      o_pool_owner_valid[p] = owner_valid_r[p];
      o_pool_owner[p]       = DEV_W'(owner_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      act_info_r <= mark_reset(slot_info_r[0]);
      act_view_r <= carry ? view_upd : slot_view_upd[0];
    end else begin
      act_info_r <= mark_reset(info_upd);
      act_view_r <= view_upd;
    end
  end

  assign o_desc_rd_en   = pop;
  assign o_desc_rd_addr = head_link.desc;

  // ---------------------------------------------------------------------------
  // Stages B to D
  // ---------------------------------------------------------------------------

  op_t a_op;

  always_comb begin
    a_op                = '0;
    a_op.voq            = act_info_r.voq;
    a_op.sub            = sub;
    a_op.deq            = deq_next;
    a_op.enq            = enq_next;
    a_op.link           = head_link;
    a_op.forward_hit[0] = i_link_wr_valid && (i_link_wr_desc == head_link.desc);
    a_op.forward[0]     = link_t'(i_link_wr_data);
    a_op.finish         = finish;
    a_op.empty          = pop ? !more : !exists;
    a_op.flush          = act_info_r.flush;
    a_op.dst_dev        = act_info_r.dst_dev;
    a_op.dst_port       = act_info_r.dst_port;
    a_op.gen            = act_info_r.gen;
    a_op.pool           = act_info_r.pool;
    a_op.cells          = act_info_r.flush ? '0 : head_cells;
    a_op.unfit          = !pop && unfit;
  end

  // The link of element m + 2 is in the table read of stage A if it was
  // written before that cycle, and comes from the enqueue writes of stages
  // A and B otherwise. It exists if the enqueue count seen by the end of
  // stage B passes m + 2.
  op_t                b_op;
  logic [COUNT_W-1:0] b_enq;

  always_comb begin
    b_op = b_r;
    b_enq = (i_list_wr_valid && (i_list_wr_voq == b_r.voq)) ? list_event.count : b_r.enq;
    b_op.linked = (b_enq != b_r.deq) && (b_enq != b_r.deq + 1'b1);
    b_op.forward_hit[1] = i_link_wr_valid && (i_link_wr_desc == b_r.link.desc);
    b_op.forward[1] = link_t'(i_link_wr_data);
    if (short_tail) begin
      b_op.finish = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_pop_r        <= 1'b0;
      b_mark_r       <= 1'b0;
      c_pop_r        <= 1'b0;
      c_mark_r       <= 1'b0;
      d_head_valid_r <= 1'b0;
    end else begin
      b_pop_r        <= pop;
      b_mark_r       <= finish;
      c_pop_r        <= b_pop_r;
      c_mark_r       <= b_mark_r;
      d_head_valid_r <= c_pop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_r          <= a_op;
    c_r          <= b_op;
    d_head_voq_r <= c_r.voq;
    d_head_sub_r <= c_r.sub;
    d_head_r     <= c_head;
  end

  assign o_deq_wr_valid  = b_pop_r;
  assign o_deq_wr_voq    = b_r.voq;
  assign o_deq_wr_count  = b_r.deq;

  assign o_head_wr_valid = {d_head_valid_r && d_head_sub_r, d_head_valid_r && !d_head_sub_r};
  assign o_head_wr_voq   = d_head_voq_r;
  assign o_head_wr_data  = d_head_r;

  // ---------------------------------------------------------------------------
  // Popped descriptors
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // The report needs only the length of the record
  record_t c_record;
  // verilator lint_on UNUSEDSIGNAL

  assign c_record          = record_t'(i_record_rd_data);

  assign o_desc_free_valid = c_pop_r;
  assign o_desc_free       = c_r.link.desc;

  assign o_pkt_valid       = c_pop_r;
  assign o_pkt_record      = i_record_rd_data;

  always_comb begin
    o_pkt_voq                 = '0;
    o_pkt_voq[VOQ_ADDR_W-1:0] = c_r.voq;
  end
  assign o_pkt_flush     = c_r.flush;
  assign o_pkt_burst_end = c_r.finish;
  assign o_pkt_dst_dev   = c_r.dst_dev;
  assign o_pkt_dst_port  = c_r.dst_port;
  assign o_pkt_gen       = c_r.gen;
  assign o_pkt_pool      = c_r.pool;
  assign o_pkt_cells     = c_r.cells;

  // ---------------------------------------------------------------------------
  // Burst reports
  // ---------------------------------------------------------------------------

  logic       [RPT_PKTS_W-1:0] acc_packets_r;
  logic       [   BYTES_W-1:0] acc_bytes_r;
  logic       [   BYTES_W-1:0] acc_cost_r;
  logic       [RPT_PKTS_W-1:0] sum_packets;
  logic       [   BYTES_W-1:0] sum_bytes;
  logic       [   BYTES_W-1:0] sum_cost;
  logic                        rpt_valid_r;
  burst_rpt_t                  rpt_r;

  always_comb begin
    sum_packets = acc_packets_r + RPT_PKTS_W'(c_pop_r);
    sum_bytes   = acc_bytes_r + (c_pop_r ? BYTES_W'(c_record.length) : '0);
    sum_cost    = acc_cost_r + (c_pop_r ? BYTES_W'(c_r.link.cost) : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_packets_r <= '0;
      acc_bytes_r   <= '0;
      acc_cost_r    <= '0;
      rpt_valid_r   <= 1'b0;
    end else begin
      rpt_valid_r <= c_mark_r;
      if (c_mark_r) begin
        acc_packets_r <= '0;
        acc_bytes_r   <= '0;
        acc_cost_r    <= '0;
      end else begin
        acc_packets_r <= sum_packets;
        acc_bytes_r   <= sum_bytes;
        acc_cost_r    <= sum_cost;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_mark_r) begin
      rpt_r.voq     <= o_pkt_voq;
      rpt_r.packets <= sum_packets;
      rpt_r.bytes   <= sum_bytes;
      rpt_r.cost    <= sum_cost;
      rpt_r.empty   <= c_r.empty;
      rpt_r.flush   <= c_r.flush;
      rpt_r.unfit   <= c_r.unfit;
      rpt_r.head    <= c_r.unfit ? PKT_COST_W'(c_r.link.cost) : '0;
    end
  end

  assign o_rpt_valid = rpt_valid_r;
  assign o_rpt       = rpt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_burst_ready <= 1'b0;
    end else begin
      o_burst_ready <= i_init_done &&
                       ((pending_r + NEXT_W'(accept) - NEXT_W'(load)) < NEXT_W'(NEXT_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Element number and VOQ of every enqueued descriptor, from the enqueue
  // writes: the new descriptor is the link target, or its sub-list's first.
  logic  [ VOQ_ADDR_W-1:0] elem_voq_r  [DESCS];
  logic  [    COUNT_W-1:0] elem_index_r[DESCS];
  logic  [    COUNT_W-1:0] enq_index;
  logic                    enq_sub;
  // verilator lint_off UNUSEDSIGNAL
  // Only the descriptor of a link is tracked
  link_t                   enq_linked;
  link_t                   enq_first;
  // verilator lint_on UNUSEDSIGNAL
  logic  [DESC_ADDR_W-1:0] enq_desc;

  always_comb begin
    enq_index  = list_event.count - 1'b1;
    enq_sub    = enq_index[0];
    enq_linked = link_t'(i_link_wr_data);
    enq_first  = list_event.first[enq_sub];
    enq_desc   = i_link_wr_valid ? enq_linked.desc : enq_first.desc;
  end

  always_ff @(posedge i_clk) begin
    if (i_list_wr_valid) begin
      elem_voq_r[enq_desc]   <= i_list_wr_voq;
      elem_index_r[enq_desc] <= enq_index;
    end
  end

  a_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> ((elem_voq_r[head_link.desc] == act_info_r.voq) &&
             (elem_index_r[head_link.desc] == act_view_r.deq)))
  else
    $error(
        "pk_buf_deq: VOQ %0d element %0d popped descriptor %0d of VOQ %0d element %0d",
        act_info_r.voq,
        act_view_r.deq,
        head_link.desc,
        elem_voq_r[head_link.desc],
        elem_index_r[head_link.desc]
    );

  a_return_linked_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active_r && ret_hit[sub] && exists) |-> c_r.linked)
  else $error("pk_buf_deq: VOQ %0d element exists but its link was not seen", act_info_r.voq);

  logic [COUNT_W-1:0] act_backlog;

  assign act_backlog = act_view_r.enq - act_view_r.deq;

  a_counts_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> (int'(act_backlog) <= int'(DESCS)))
  else $error("pk_buf_deq: VOQ %0d dequeued past its enqueue count", act_info_r.voq);

  a_packet_count_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_pop_r |-> (acc_packets_r != '1))
  else $error("pk_buf_deq: burst packet count overflows");

  for (genvar p = 0; p < POOL_CODES; p++) begin : g_pool_checks
    a_room_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(room_r[p]) <= int'(pool_cells(BUILD, p)))
    else $error("pk_buf_deq: pool %0d has more room than cells", p);

    a_turn_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owner_valid_r[p] |-> int'(turn_age_r[p]) <= int'(TURN_CYCLES))
    else $error("pk_buf_deq: turn of pool %0d outlived its limit", p);
  end

  a_pool_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ended_short |-> finish && !act_info_r.flush)
  else $error("pk_buf_deq: burst cut by its pool goes on");

  a_room_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> POOL_ROOM_W'(head_cells) <= act_room_r && act_room_r == room_r[act_info_r.pool])
  else $error("pk_buf_deq: packet popped without room in its pool");

  // Link pool bursts: an open pool at the first pop, and later pops within
  // the budget, so a burst holds at most the cap or its first packet
  logic [POOL_ROOM_W-1:0] act_taken_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      act_taken_r <= '0;
    end else if (take) begin
      act_taken_r <= act_taken_r + POOL_ROOM_W'(head_cells);
    end
  end

  a_link_open_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && act_link_r && act_first_r) |-> act_room_r >= POOL_ROOM_W'(PKT_CELLS_MAX))
  else $error("pk_buf_deq: burst started on link pool %0d with %0d cells free", act_info_r.pool, act_room_r);

  a_link_burst_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && act_link_r && !act_first_r)
      |-> int'(act_taken_r) + int'(head_cells) <= int'(LINK_BURST_CELLS))
  else $error("pk_buf_deq: burst on link pool %0d reserved %0d cells past its cap", act_info_r.pool,
              int'(act_taken_r) + int'(head_cells));

  a_link_pool_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> act_link_r == is_link_pool(act_info_r.pool))
  else $error("pk_buf_deq: pool %0d taken for the wrong kind", act_info_r.pool);

  // A packet that overdraws the balance was popped with the right
  a_overdraw_right :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && bal_after[BAL_W]) |-> act_info_r.right)
  else $error("pk_buf_deq: VOQ %0d overdrew its balance without the right", act_info_r.voq);

  a_unfit_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unfit |-> (finish && !pop && !act_info_r.flush))
  else $error("pk_buf_deq: burst of VOQ %0d goes on past a head that does not fit", act_info_r.voq);

  a_short_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) short_tail |-> b_pop_r && b_r.voq == act_info_r.voq)
  else $error("pk_buf_deq: burst stopped by its pool away from its last pop");

  a_queue_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(pq_slots_r) <= int'(PQ_DEPTH)) && (slot_count_r <= NEXT_W'(NEXT_DEPTH)) &&
    (slot_count_r <= pending_r))
  else $error("pk_buf_deq: queue accounting out of range");

  a_pop_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pop && !act_info_r.flush) |-> (act_info_r.gen == gen_r[act_info_r.dst_dev[DEV_AW-1:0]]))
  else $error("pk_buf_deq: VOQ %0d popped for a device reset since its burst started", act_info_r.voq);

  a_burst_voq_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (int'(i_burst.voq) < int'(VOQS)))
  else $error("pk_buf_deq: burst for VOQ %0d outside the build", i_burst.voq);

  a_burst_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_burst_valid && !o_burst_ready) |=> (!i_rst_n || (i_burst_valid && $stable(
      i_burst
  ))))
  else $error("pk_buf_deq: burst changed while waiting");
`endif

endmodule

// =============================================================================
// pk_ing_sched.sv : active-destination scheduler of VOQ bursts
// =============================================================================

module pk_ing_sched
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned DEVICES = BUILD.devices
) (
  input logic i_clk,
  input logic i_rst_n,

  // Eligibility events from pk_voq
  input logic      i_elig_valid,
  input elig_evt_t i_elig,

  // Burst requests to pk_voq
  output logic       o_burst_req_valid,
  input  logic       i_burst_req_ready,
  output burst_req_t o_burst_req,

  // Device and pool state from pk_ftx, pk_ctl and pk_buf
  input logic [  DEVICES-1:0]             i_dev_ready,
  input logic [  DEVICES-1:0]             i_peer_synced,
  input logic [  DEVICES-1:0][POOL_W-1:0] i_dev_pool,
  input logic [MAX_POOLS-1:0]             i_pool_open,
  input logic [MAX_POOLS-1:0]             i_pool_owner_valid,
  input logic [MAX_POOLS-1:0][ DEV_W-1:0] i_pool_owner,

  output ing_sched_stats_t o_stats
);

  // ---------------------------------------------------------------------------
  // Sizes and local types
  // ---------------------------------------------------------------------------

  localparam int unsigned PORTS = BUILD.voq_ports;
  localparam int unsigned PORT_IDX_W = $clog2(PORTS);
  localparam int unsigned DEV_IDX_W = $clog2(DEVICES);
  localparam int unsigned LANES = 2;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned FIFO_CNT_W = $clog2(PORTS + 1);

  // Parked lanes wait on a list of their device, or of their pool when the
  // device is ready and the pool is full
  localparam int unsigned LISTS = DEVICES + MAX_POOLS;
  localparam int unsigned LIST_W = $clog2(LISTS);
  localparam int unsigned POOL_CODES = 2 ** POOL_W;

  // Lane 1 holds the reserved-flow classes and is served first
  localparam logic LANE_BEST = 1'b0;
  localparam logic LANE_RESERV = 1'b1;

  // Eligible classes of a destination per lane, and its device
  typedef struct packed {
    logic [LANES-1:0][CLASSES-1:0] bits;
    logic [DEV_IDX_W-1:0]          dev;
  } dest_t;

  // Class pointer of each lane
  typedef struct packed {logic [LANES-1:0][TC_W-1:0] lane;} pointer_t;

  // A parked destination lane
  typedef struct packed {
    logic                  lane;
    logic [PORT_IDX_W-1:0] port;
  } node_t;

  localparam int unsigned DEST_W = $bits(dest_t);
  localparam int unsigned PTR_W = $bits(pointer_t);

  typedef enum logic [1:0] {
    PICK_DROP  = 2'd0,
    PICK_PARK  = 2'd1,
    PICK_ISSUE = 2'd2
  } outcome_e;

  // ---------------------------------------------------------------------------
  // Destination state in flops
  // ---------------------------------------------------------------------------

  // A destination has at most one burst running. Each lane of it is either
  // queued (in its lane FIFO, parked or being unparked) or not.
  logic [     PORTS-1:0]              busy_r;
  logic [     LANES-1:0][  PORTS-1:0] queued_r;

  // Port compares and bit lookups of stage 2, taken a cycle early
  logic                               event_hit_r;
  logic                               pick_event_hit_r;
  logic                               pick_pointer_hit_r;
  logic                               same_port_r;
  logic                               event_busy_r;
  logic                               pick_busy_r;
  logic [     LANES-1:0]              event_queued_r;

  // ---------------------------------------------------------------------------
  // Device and pool state
  // ---------------------------------------------------------------------------

  // The inputs enter through one register. A second one holds the ready bit,
  // the pool and the pool's room of each device, all of the same cycle, for
  // the pick decision. A device on a pool code without a list (POOL_NONE)
  // counts as not ready. While another device holds pk_buf's turn on the
  // pool, the pool counts as closed for the device, whose bursts pk_buf would
  // refuse.
  logic [   DEVICES-1:0]              ready_in_r;
  logic [   DEVICES-1:0][ POOL_W-1:0] pool_in_r;
  logic [ MAX_POOLS-1:0]              open_r;
  logic [ MAX_POOLS-1:0]              owner_valid_r;
  logic [ MAX_POOLS-1:0][  DEV_W-1:0] owner_r;
  logic [   DEVICES-1:0]              ready_r;
  logic [   DEVICES-1:0][ POOL_W-1:0] pool_r;
  logic [   DEVICES-1:0]              open_dev_r;
  logic [   DEVICES-1:0]              listed;
  logic [   DEVICES-1:0]              open_dev;
  logic [ MAX_POOLS-1:0]              leave;
  logic [POOL_CODES-1:0]              open_code;
  logic [POOL_CODES-1:0]              owner_valid_code;
  logic [POOL_CODES-1:0][DEVICES-1:0] owner_is;

  // Codes without a pool read as closed
  assign open_code        = POOL_CODES'(open_r);
  assign owner_valid_code = POOL_CODES'(owner_valid_r);

  // Each pool's owner decoded, so that a device selects one bit of its pool
  always_comb begin
    owner_is = '0;
    for (int unsigned p = 0; p < MAX_POOLS; p++) begin
      for (int unsigned d = 0; d < DEVICES; d++) begin
        owner_is[p][d] = owner_r[p] == DEV_W'(d);
      end
    end
  end

  always_comb begin
    leave = '0;
    for (int unsigned d = 0; d < DEVICES; d++) begin
      listed[d]   = pool_in_r[d] < POOL_W'(MAX_POOLS);
      open_dev[d] = open_code[pool_in_r[d]];
      if (owner_valid_code[pool_in_r[d]] && !owner_is[pool_in_r[d]][d]) begin
        open_dev[d] = 1'b0;
      end
      for (int unsigned p = 0; p < MAX_POOLS; p++) begin
        if ((pool_r[d] == POOL_W'(p)) && (pool_in_r[d] != POOL_W'(p))) begin
          leave[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_in_r    <= '0;
      pool_in_r     <= '0;
      open_r        <= '0;
      owner_valid_r <= '0;
      ready_r       <= '0;
      pool_r        <= '0;
      open_dev_r    <= '0;
    end else begin
      ready_in_r    <= i_dev_ready & i_peer_synced;
      pool_in_r     <= i_dev_pool;
      open_r        <= i_pool_open;
      owner_valid_r <= i_pool_owner_valid;
      ready_r       <= ready_in_r & listed;
      pool_r        <= pool_in_r;
      open_dev_r    <= open_dev;
    end
  end

  always_ff @(posedge i_clk) begin
    owner_r <= i_pool_owner;
  end

  // ---------------------------------------------------------------------------
  // Table clear after reset
  // ---------------------------------------------------------------------------

  // The bitmaps and pointers are cleared once. pk_voq clears its own tables
  // for longer after the same reset and sends no event before it has done.
  logic                  init_r;
  logic [PORT_IDX_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == PORT_IDX_W'(PORTS - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event pipeline
  // ---------------------------------------------------------------------------

  // Stage 0 reads the destination, stage 2 applies the event and stage 3
  // writes both copies. Writes to the same port in stages 0 to 2 are held.
  typedef struct packed {
    logic [PORT_IDX_W-1:0] port;
    logic [TC_W-1:0]       tc;
    logic [DEV_IDX_W-1:0]  dev;
    logic                  eligible;
    logic                  reserved;
    logic                  burst_done;
    logic                  held;
    dest_t                 dest;
  } event_t;

  logic                    e1_valid_r;
  logic                    e2_valid_r;
  logic                    e3_valid_r;
  event_t                  e0_event;
  event_t                  e1_r;
  event_t                  e2_r;
  event_t                  e1_nxt;
  logic   [PORT_IDX_W-1:0] e3_port_r;
  dest_t                   e3_dest_r;
  logic                    e3_moved_r;
  logic   [ DEV_IDX_W-1:0] e3_old_dev_r;
  logic   [    DEST_W-1:0] event_rd_data;
  dest_t                   event_dest;
  dest_t                   event_dest_new;

  always_comb begin
    e0_event            = '0;
    e0_event.port       = i_elig.voq[TC_W+:PORT_IDX_W];
    e0_event.tc         = i_elig.voq[TC_W-1:0];
    e0_event.dev        = i_elig.dst_dev[DEV_IDX_W-1:0];
    e0_event.eligible   = i_elig.eligible;
    e0_event.reserved   = i_elig.reserved;
    e0_event.burst_done = i_elig.burst_done;
    if (e3_valid_r && (e3_port_r == e0_event.port)) begin
      e0_event.held = 1'b1;
      e0_event.dest = e3_dest_r;
    end

    e1_nxt = e1_r;
    if (e3_valid_r && (e3_port_r == e1_r.port)) begin
      e1_nxt.held = 1'b1;
      e1_nxt.dest = e3_dest_r;
    end

    if (e3_valid_r && event_hit_r) begin
      event_dest = e3_dest_r;
    end else if (e2_r.held) begin
      event_dest = e2_r.dest;
    end else begin
      event_dest = dest_t'(event_rd_data);
    end

    event_dest_new                            = event_dest;
    event_dest_new.dev                        = e2_r.dev;
    event_dest_new.bits[LANE_BEST][e2_r.tc]   = e2_r.eligible && !e2_r.reserved;
    event_dest_new.bits[LANE_RESERV][e2_r.tc] = e2_r.eligible && e2_r.reserved;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      e3_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= i_elig_valid;
      e2_valid_r <= e1_valid_r;
      e3_valid_r <= e2_valid_r;
    end
  end

  // A queued lane whose event names another device may be parked on the old
  // device's list or its pool's list, which then must be walked once for the
  // lane to reach its new device.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e3_moved_r <= 1'b0;
    end else begin
      e3_moved_r <= e2_valid_r && (event_dest.dev != e2_r.dev) && (event_queued_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    e3_old_dev_r <= event_dest.dev;
  end

  always_ff @(posedge i_clk) begin
    e1_r      <= e0_event;
    e2_r      <= e1_nxt;
    e3_port_r <= e2_r.port;
    e3_dest_r <= event_dest_new;
  end

  logic                   dest_wr_en;
  logic  [PORT_IDX_W-1:0] dest_wr_addr;
  dest_t                  dest_wr_data;

  assign dest_wr_en   = init_r || e3_valid_r;
  assign dest_wr_addr = init_r ? init_addr_r : e3_port_r;
  assign dest_wr_data = init_r ? '0 : e3_dest_r;

  pk_ram_1r1w #(
    .WIDTH(DEST_W),
    .DEPTH(PORTS)
  ) u_event_dest (
    .i_clk    (i_clk),
    .i_wr_en  (dest_wr_en),
    .i_wr_addr(dest_wr_addr),
    .i_wr_data(dest_wr_data),
    .i_rd_en  (i_elig_valid),
    .i_rd_addr(e0_event.port),
    .o_rd_data(event_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Lane FIFOs
  // ---------------------------------------------------------------------------

  logic [     LANES-1:0]                 push;
  logic [     LANES-1:0]                 push_r;
  logic [PORT_IDX_W-1:0]                 push_port_r;
  logic [     LANES-1:0]                 push_ready;
  logic [     LANES-1:0]                 fifo_valid;
  logic [     LANES-1:0]                 fifo_pop;
  logic [     LANES-1:0][PORT_IDX_W-1:0] fifo_port;
  logic [     LANES-1:0][FIFO_CNT_W-1:0] fifo_count;

  // The push is registered so that the pick decision does not reach the
  // FIFO write in the same cycle. The lane is marked queued a cycle before
  // it is in its FIFO, which only delays its pick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= '0;
    end else begin
      push_r <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    push_port_r <= e2_r.port;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pk_fifo_ram #(
      .WIDTH(PORT_IDX_W),
      .DEPTH(PORTS)
    ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push_r[lane]),
      .o_ready(push_ready[lane]),
      .i_data (push_port_r),
      .o_valid(fifo_valid[lane]),
      .i_ready(fifo_pop[lane]),
      .o_data (fifo_port[lane]),
      .o_count(fifo_count[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Pick pipeline
  // ---------------------------------------------------------------------------

  // Stage 0 takes the next destination lane: reserved FIFO first, then a
  // destination returning from parking, then the best-effort FIFO. Stage 2
  // decides, and stage 3 writes the class pointer.
  typedef struct packed {
    node_t             node;
    logic              paced;
    logic [POOL_W-1:0] pool;
    logic              dest_held;
    dest_t             dest;
    logic              pointer_held;
    pointer_t          pointer;
  } pick_t;

  logic                      walk_valid;
  logic                      walk_paced;
  logic     [    POOL_W-1:0] walk_pool;
  logic                      pick_hold;
  node_t                     walk_node;
  logic                      walk_take;
  logic     [  CREDIT_W-1:0] credit_r;
  logic                      pick;
  node_t                     pick_node;
  logic                      p1_valid_r;
  logic                      p2_valid_r;
  logic                      p3_valid_r;
  pick_t                     p0_pick;
  pick_t                     p1_r;
  pick_t                     p1_nxt;
  pick_t                     p2_r;
  logic     [PORT_IDX_W-1:0] p3_port_r;
  pointer_t                  p3_pointer_r;
  logic     [    DEST_W-1:0] pick_rd_data;
  logic     [     PTR_W-1:0] pointer_rd_data;

  always_comb begin
    // No pick while a stopped walk waits for a park to land
    pick = (credit_r != '0) && !pick_hold &&
           (fifo_valid[LANE_RESERV] || walk_valid || fifo_valid[LANE_BEST]);
    fifo_pop = '0;
    walk_take = 1'b0;
    pick_node = '0;
    if (fifo_valid[LANE_RESERV]) begin
      pick_node.lane        = LANE_RESERV;
      pick_node.port        = fifo_port[LANE_RESERV];
      fifo_pop[LANE_RESERV] = pick;
    end else if (walk_valid) begin
      pick_node = walk_node;
      walk_take = pick;
    end else begin
      pick_node.lane      = LANE_BEST;
      pick_node.port      = fifo_port[LANE_BEST];
      fifo_pop[LANE_BEST] = pick;
    end

    p0_pick       = '0;
    p0_pick.node  = pick_node;
    p0_pick.paced = walk_take && walk_paced;
    p0_pick.pool  = walk_pool;
    if (e3_valid_r && (e3_port_r == pick_node.port)) begin
      p0_pick.dest_held = 1'b1;
      p0_pick.dest      = e3_dest_r;
    end
    if (p3_valid_r && (p3_port_r == pick_node.port)) begin
      p0_pick.pointer_held = 1'b1;
      p0_pick.pointer      = p3_pointer_r;
    end

    p1_nxt = p1_r;
    if (e3_valid_r && (e3_port_r == p1_r.node.port)) begin
      p1_nxt.dest_held = 1'b1;
      p1_nxt.dest      = e3_dest_r;
    end
    if (p3_valid_r && (p3_port_r == p1_r.node.port)) begin
      p1_nxt.pointer_held = 1'b1;
      p1_nxt.pointer      = p3_pointer_r;
    end
  end

  pk_ram_1r1w #(
    .WIDTH(DEST_W),
    .DEPTH(PORTS)
  ) u_pick_dest (
    .i_clk    (i_clk),
    .i_wr_en  (dest_wr_en),
    .i_wr_addr(dest_wr_addr),
    .i_wr_data(dest_wr_data),
    .i_rd_en  (pick),
    .i_rd_addr(pick_node.port),
    .o_rd_data(pick_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(PTR_W),
    .DEPTH(PORTS)
  ) u_pointer (
    .i_clk    (i_clk),
    .i_wr_en  (init_r || p3_valid_r),
    .i_wr_addr(init_r ? init_addr_r : p3_port_r),
    .i_wr_data(init_r ? '0 : p3_pointer_r),
    .i_rd_en  (pick),
    .i_rd_addr(pick_node.port),
    .o_rd_data(pointer_rd_data)
  );

  // Stage 2 decision
  dest_t                  pick_dest;
  pointer_t               pick_pointer;
  pointer_t               pointer_new;
  logic     [CLASSES-1:0] lane_bits;
  logic     [   TC_W-1:0] lane_pointer;
  logic     [   TC_W-1:0] class_candidate;
  logic                   class_found;
  logic     [   TC_W-1:0] class_index;
  outcome_e               outcome;
  logic     [ LIST_W-1:0] park_list;

  always_comb begin
    if (e3_valid_r && pick_event_hit_r) begin
      pick_dest = e3_dest_r;
    end else if (p2_r.dest_held) begin
      pick_dest = p2_r.dest;
    end else begin
      pick_dest = dest_t'(pick_rd_data);
    end
    if (p3_valid_r && pick_pointer_hit_r) begin
      pick_pointer = p3_pointer_r;
    end else if (p2_r.pointer_held) begin
      pick_pointer = p2_r.pointer;
    end else begin
      pick_pointer = pointer_t'(pointer_rd_data);
    end

    lane_bits    = pick_dest.bits[p2_r.node.lane];
    lane_pointer = pick_pointer.lane[p2_r.node.lane];

    // Next eligible class after the pointer, wrapping
    class_found = 1'b0;
    class_index = '0;
    for (int unsigned step = CLASSES; step >= 1; step--) begin
      class_candidate = lane_pointer + TC_W'(step);
      if (lane_bits[class_candidate]) begin
        class_found = 1'b1;
        class_index = class_candidate;
      end
    end

    if (pick_busy_r || !class_found) begin
      outcome = PICK_DROP;
    end else if (!ready_r[pick_dest.dev] || !open_dev_r[pick_dest.dev]) begin
      outcome = PICK_PARK;
    end else begin
      outcome = PICK_ISSUE;
    end

    // Device list while the device is not ready, else its pool's list
    if (ready_r[pick_dest.dev]) begin
      park_list = LIST_W'(DEVICES) + LIST_W'(pool_r[pick_dest.dev]);
    end else begin
      park_list = LIST_W'(pick_dest.dev);
    end

    pointer_new                      = pick_pointer;
    pointer_new.lane[p2_r.node.lane] = class_index;
  end

  logic issue;
  logic park;

  assign issue = p2_valid_r && (outcome == PICK_ISSUE);
  assign park  = p2_valid_r && (outcome == PICK_PARK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= pick;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_r         <= p0_pick;
    p2_r         <= p1_nxt;
    p3_port_r    <= p2_r.node.port;
    p3_pointer_r <= pointer_new;
  end

  // ---------------------------------------------------------------------------
  // Membership
  // ---------------------------------------------------------------------------

  // The pick of stage 2 and the event of stage 2 act on the flops in one
  // cycle. The event sees the pick's result, so a lane dropped by a pick
  // that missed a new eligible class is queued again by the event. Each
  // update is decoded per port, and the event reads the pick's result
  // through a port compare instead of the updated vector.
  logic                        pick_drop;
  logic                        event_done;
  logic                        event_busy;
  logic [LANES-1:0]            event_queued;
  logic [PORTS-1:0]            issue_dec;
  logic [PORTS-1:0]            done_dec;
  logic [LANES-1:0][PORTS-1:0] drop_dec;
  logic [LANES-1:0][PORTS-1:0] push_dec;
  logic [PORTS-1:0]            busy_nxt;
  logic [LANES-1:0][PORTS-1:0] queued_nxt;

  assign pick_drop  = p2_valid_r && (outcome != PICK_PARK);
  assign event_done = e2_valid_r && e2_r.burst_done;
  assign event_busy = !event_done && (event_busy_r || (issue && same_port_r));

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      event_queued[lane] = event_queued_r[lane]
                        && !(pick_drop && same_port_r && (p2_r.node.lane == 1'(lane)));
      push[lane] = e2_valid_r && (event_dest_new.bits[lane] != '0) && !event_queued[lane]
                && !event_busy;
    end
  end

  always_comb begin
    issue_dec                                = '0;
    done_dec                                 = '0;
    drop_dec                                 = '0;
    push_dec                                 = '0;
    issue_dec[p2_r.node.port]                = issue;
    done_dec[e2_r.port]                      = event_done;
    drop_dec[p2_r.node.lane][p2_r.node.port] = pick_drop;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      push_dec[lane][e2_r.port] = push[lane];
    end
    busy_nxt = (busy_r | issue_dec) & ~done_dec;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      queued_nxt[lane] = (queued_r[lane] & ~drop_dec[lane]) | push_dec[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      queued_r <= '0;
    end else begin
      busy_r   <= busy_nxt;
      queued_r <= queued_nxt;
    end
  end

  // Stage 2 lookups a cycle early
  logic             event_same_next;
  logic             pick_event_next;
  logic             pick_pointer_next;
  logic             same_port_next;
  logic             event_pick_next;
  logic             event_busy_next;
  logic             pick_busy_next;
  logic [LANES-1:0] event_queued_next;

  // Stage 1 ports are compared with the ports that stages 2 and 3 will hold,
  // and the busy and queued bits are read with this cycle's updates applied,
  // so stage 2 selects nothing by port ahead of the fanout to the vectors
  always_comb begin
    event_same_next = e2_r.port == e1_r.port;
    pick_event_next = e2_r.port == p1_r.node.port;
    pick_pointer_next = p2_r.node.port == p1_r.node.port;
    same_port_next = p1_r.node.port == e1_r.port;
    event_pick_next = p2_r.node.port == e1_r.port;

    event_busy_next = (busy_r[e1_r.port] || (issue && event_pick_next)) &&
                      !(event_done && event_same_next);
    pick_busy_next  = (busy_r[p1_r.node.port] || (issue && pick_pointer_next)) &&
                      !(event_done && pick_event_next);

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      event_queued_next[lane] =
          (queued_r[lane][e1_r.port] &&
           !(pick_drop && (p2_r.node.lane == 1'(lane)) && event_pick_next)) ||
          (push[lane] && event_same_next);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_busy_r   <= 1'b0;
      pick_busy_r    <= 1'b0;
      event_queued_r <= '0;
    end else begin
      event_busy_r   <= event_busy_next;
      pick_busy_r    <= pick_busy_next;
      event_queued_r <= event_queued_next;
    end
  end

  always_ff @(posedge i_clk) begin
    event_hit_r        <= event_same_next;
    pick_event_hit_r   <= pick_event_next;
    pick_pointer_hit_r <= pick_pointer_next;
    same_port_r        <= same_port_next;
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  logic                out_ready;
  logic                out_valid;
  logic [   VOQ_W-1:0] out_voq;
  logic [   VOQ_W-1:0] issue_voq;
  logic [CREDIT_W-1:0] out_count;
  logic                out_pop;

  always_comb begin
    issue_voq                   = '0;
    issue_voq[TC_W-1:0]         = class_index;
    issue_voq[TC_W+:PORT_IDX_W] = p2_r.node.port;
  end

  pk_fifo #(
    .WIDTH(VOQ_W),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(issue),
    .o_ready(out_ready),
    .i_data (issue_voq),
    .o_valid(out_valid),
    .i_ready(i_burst_req_ready),
    .o_data (out_voq),
    .o_count(out_count)
  );

  assign out_pop           = out_valid && i_burst_req_ready;
  assign o_burst_req_valid = out_valid;
  assign o_burst_req.voq   = out_voq;

  // A pick holds an output slot from stage 0 until its request leaves, or
  // until stage 2 when it issues nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(pick) + CREDIT_W'(p2_valid_r && !issue) + CREDIT_W'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats.burst_started <= issue;
      o_stats.dest_parked   <= park;
    end
  end

  // ---------------------------------------------------------------------------
  // Parking
  // ---------------------------------------------------------------------------

  pk_ing_sched_park #(
    .DEVICES(DEVICES),
    .PORTS  (PORTS)
  ) u_park (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ready      (ready_r),
    .i_open       (open_r),
    .i_open_next  (i_pool_open),
    .i_leave      (leave),
    .i_moved      (e3_moved_r),
    .i_moved_dev  (LIST_W'(e3_old_dev_r)),
    .i_moved_pool (pool_r[e3_old_dev_r]),
    .i_park       (park),
    .i_park_node  (p2_r.node),
    .i_park_list  (park_list),
    .i_paced_issue(issue && p2_r.paced),
    .i_paced_pool (p2_r.pool),
    .o_walk_valid (walk_valid),
    .o_walk_node  (walk_node),
    .o_walk_paced (walk_paced),
    .o_walk_pool  (walk_pool),
    .i_walk_take  (walk_take),
    .o_pick_hold  (pick_hold)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push_r & ~push_ready) == '0)
  else $error("pk_ing_sched: lane FIFO overflows");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> out_ready)
  else $error("pk_ing_sched: request queue overflows");

  a_credit_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credit_r) + int'(p1_valid_r) + int'(p2_valid_r) + int'(out_count) == int'(OUT_DEPTH))
  else $error("pk_ing_sched: request credit does not match the pipeline");

  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e2_valid_r && e2_r.burst_done) |-> busy_r[e2_r.port])
  else $error("pk_ing_sched: burst done for port %0d with no burst", e2_r.port);

  a_pick_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_valid_r |-> queued_r[p2_r.node.lane][p2_r.node.port])
  else
    $error(
      "pk_ing_sched: port %0d lane %0d picked while not queued", p2_r.node.port, p2_r.node.lane
    );

  // Each lane of a port is in at most one list or FIFO, so the FIFOs never
  // hold more than the ports
  a_fifo_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(fifo_count[0]) <= int'(PORTS)) && (int'(fifo_count[1]) <= int'(PORTS)))
  else $error("pk_ing_sched: lane FIFO holds more than the ports");

  // A ready device always has a pool with a list
  a_pool_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (park && ready_r[pick_dest.dev]) |-> (pool_r[pick_dest.dev] < POOL_W'(MAX_POOLS)))
  else $error("pk_ing_sched: lane parked on pool %0d, which has no list", pool_r[pick_dest.dev]);

  // Every queued lane is in exactly one FIFO, list, walk or pick stage
  int lanes_placed;

  always_comb begin
    lanes_placed = int'(fifo_count[0]) + int'(fifo_count[1]) + int'(push_r[0]) + int'(push_r[1]) +
                   int'(p1_valid_r) + int'(p2_valid_r) + u_park.lanes_held;
  end

  a_lanes_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lanes_placed == $countones(queued_r))
  else $error("pk_ing_sched: %0d lanes queued, %0d placed", $countones(queued_r), lanes_placed);

  a_no_event_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !i_elig_valid)
  else $error("pk_ing_sched: eligibility event while the tables are cleared");

  // The request is a flop, which the reset clears at its first edge. The
  // first edge of the simulation is skipped, because the flops still hold
  // their start-up values there.
  bit started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    (started && !i_rst_n && $past(!i_rst_n)) |-> !o_burst_req_valid)
  else $error("pk_ing_sched: request valid in reset");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_burst_req_valid && !i_burst_req_ready) |=>
    (!i_rst_n || (o_burst_req_valid && $stable(
    o_burst_req
  ))))
  else $error("pk_ing_sched: request changed while waiting");
`endif

endmodule

// =============================================================================
// pk_ing_sched_park.sv : parking lists and walker of the scheduler
// =============================================================================

module pk_ing_sched_park
  import pk_pkg::*;
#(
  parameter  int unsigned DEVICES = 16,
  parameter  int unsigned PORTS   = 128,
  localparam int unsigned NODE_W  = $clog2(PORTS) + 1,
  localparam int unsigned LISTS   = DEVICES + MAX_POOLS,
  localparam int unsigned LIST_W  = $clog2(LISTS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Device and pool state of the pick decision
  input logic [  DEVICES-1:0] i_ready,
  input logic [MAX_POOLS-1:0] i_open,
  input logic [MAX_POOLS-1:0] i_open_next,
  input logic [MAX_POOLS-1:0] i_leave,

  // Queued lane moved away from this device
  input logic              i_moved,
  input logic [LIST_W-1:0] i_moved_dev,
  input logic [POOL_W-1:0] i_moved_pool,

  // Park decided at stage 2
  input logic              i_park,
  input logic [NODE_W-1:0] i_park_node,
  input logic [LIST_W-1:0] i_park_list,

  // Lane of a paced walk issued at stage 2
  input logic              i_paced_issue,
  input logic [POOL_W-1:0] i_paced_pool,

  // Walker toward the pick stage
  output logic              o_walk_valid,
  output logic [NODE_W-1:0] o_walk_node,
  output logic              o_walk_paced,
  output logic [POOL_W-1:0] o_walk_pool,
  input  logic              i_walk_take,
  output logic              o_pick_hold
);

  localparam int unsigned NODES = 2 * PORTS;
  localparam int unsigned POOL_CODES = 2 ** POOL_W;

  // Until a lane of it is issued after its pool opened, a pool list hands out
  // one lane per walk. Once such a lane is issued, the list is left alone for
  // POOL_PACE cycles, which covers the loop from the decision through pk_buf's
  // pop to the fall of i_pool_open.
  localparam int unsigned POOL_PACE = 16;
  localparam int unsigned PACE_W = $clog2(POOL_PACE + 1);

  // Codes without a pool read as closed
  logic [POOL_CODES-1:0] open_next_code;

  assign open_next_code = POOL_CODES'(i_open_next);

  // ---------------------------------------------------------------------------
  // Lists and park register
  // ---------------------------------------------------------------------------

  // List d holds the parked lanes of device d while it is not ready, and list
  // DEVICES + p those of ready devices whose pool p is full. A list is walked
  // when its device is ready or its pool open, and once when it is marked
  // for a lane that may have to leave it. The walker detaches the whole list
  // and hands its lanes back to the pick stage, one every two cycles. A
  // search over the lists, pipelined by one register, finds the next one.
  logic [ LISTS-1:0] parked_r;
  logic [NODE_W-1:0] head_r      [LISTS];
  logic [NODE_W-1:0] tail_r      [LISTS];
  logic              park_r;
  logic [NODE_W-1:0] park_node_r;
  logic [LIST_W-1:0] park_list_r;

  // The park reaches its list a cycle after the decision, which keeps the
  // pool lookup off the path to the link RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_r <= 1'b0;
    end else begin
      park_r <= i_park;
    end
  end

  always_ff @(posedge i_clk) begin
    park_node_r <= i_park_node;
    park_list_r <= i_park_list;
  end

  // ---------------------------------------------------------------------------
  // Search and walk
  // ---------------------------------------------------------------------------

  logic [MAX_POOLS-1:0][PACE_W-1:0] pace_r;
  logic [MAX_POOLS-1:0]             fresh_r;
  logic                             start_fresh;

  logic                             walk_active_r;
  logic                             walk_pool_r;
  logic                             walk_whole_r;
  logic                             walk_taken_r;
  logic                             walk_paced_r;
  logic [   POOL_W-1:0]             walk_pool_index_r;
  logic [   POOL_W-1:0]             walk_pool_index_nxt;
  logic                             walk_closed_r;
  logic [   LIST_W-1:0]             walk_list_r;
  logic                             out_valid_r;
  logic [   NODE_W-1:0]             out_node_r;
  logic [   NODE_W-1:0]             walk_tail_r;
  logic                             next_valid_r;
  logic [   NODE_W-1:0]             next_node_r;
  logic                             read_d1_r;
  logic                             read_d2_r;
  logic [   NODE_W-1:0]             park_rd_data;
  logic [   LIST_W-1:0]             search_start_r;
  logic                             search_valid;
  logic                             search_found;
  logic [   LIST_W-1:0]             search_index;
  logic                             search_valid_r;
  logic                             search_found_r;
  logic [   LIST_W-1:0]             search_index_r;
  logic                             start;
  logic [    LISTS-1:0]             candidates;
  logic [   NODE_W-1:0]             load_node;
  logic                             load;
  logic                             read_issue;
  logic [   NODE_W-1:0]             arrived;
  logic                             walk_stop;
  logic                             restore;
  logic [    LISTS-1:0]             release_r;
  logic [    LISTS-1:0]             release_nxt;
  logic [    LISTS-1:0]             release_ask;
  logic                             start_release;

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      candidates[d] = parked_r[d] && (i_ready[d] || release_r[d]);
    end
    for (int unsigned p = 0; p < MAX_POOLS; p++) begin
      candidates[DEVICES+p] = parked_r[DEVICES+p] &&
                              ((i_open[p] && (pace_r[p] == '0)) || release_r[DEVICES+p]);
    end
  end

  assign arrived = park_rd_data;

  pk_find_next #(
    .N       (LISTS),
    .PIPELINE(1)
  ) u_search (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(!walk_active_r),
    .i_vec  (candidates),
    .i_start(search_start_r),
    .o_valid(search_valid),
    .o_found(search_found),
    .o_index(search_index)
  );

  // The search result is registered once more, which keeps the search's
  // group select off the path to the link RAM. It is then two cycles old, so
  // the list is checked again. A list that takes a park in this cycle is
  // left for a later search.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_valid_r <= 1'b0;
    end else begin
      search_valid_r <= search_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    search_found_r <= search_found;
    search_index_r <= search_index;
  end

  assign start = !walk_active_r && search_valid_r && search_found_r &&
                 candidates[search_index_r] && !(park_r && (park_list_r == search_index_r));

  // A walk of a pool list stops after its first lane, or when the pool
  // closes. The lanes not yet offered go back to the head of the list, ahead
  // of the lanes parked since, once no park is in flight (both write the
  // links).
  assign walk_stop = walk_active_r && walk_pool_r && !walk_whole_r &&
                     ((walk_paced_r && walk_taken_r) || walk_closed_r);
  assign restore = walk_stop && out_valid_r && !park_r;
  assign o_pick_hold = walk_stop && out_valid_r && park_r;

  // The node is selected by the walk state alone, since a start comes only
  // from an idle walker and the link read ignores its address without a load.
  // This keeps the start decision off the read address.
  always_comb begin
    if (!walk_active_r) begin
      load_node = head_r[search_index_r];
    end else if (next_valid_r) begin
      load_node = next_node_r;
    end else begin
      load_node = arrived;
    end

    load = start || (walk_active_r && (i_walk_take || !out_valid_r) &&
                     !(i_walk_take && (out_node_r == walk_tail_r)) &&
                     (next_valid_r || read_d2_r));
    read_issue = load && (start ? (head_r[search_index_r] != tail_r[search_index_r]) :
                                  (load_node != walk_tail_r));
  end

  // The walked pool's open bit is looked up a cycle early from the value
  // that i_open takes next, which keeps the lookup off the pick select
  assign walk_pool_index_nxt = start ? POOL_W'(search_index_r - LIST_W'(DEVICES)) :
                                       walk_pool_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_closed_r <= 1'b1;
    end else begin
      walk_closed_r <= !open_next_code[walk_pool_index_nxt];
    end
  end

  assign o_walk_valid = out_valid_r && !walk_stop;
  assign o_walk_node  = out_node_r;
  assign o_walk_paced = walk_paced_r;
  assign o_walk_pool  = walk_pool_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r     <= 1'b0;
      walk_pool_r       <= 1'b0;
      walk_whole_r      <= 1'b0;
      walk_taken_r      <= 1'b0;
      walk_paced_r      <= 1'b0;
      walk_pool_index_r <= '0;
      walk_list_r       <= '0;
      out_valid_r       <= 1'b0;
      next_valid_r      <= 1'b0;
      read_d1_r         <= 1'b0;
      read_d2_r         <= 1'b0;
      search_start_r    <= '0;
    end else begin
      read_d1_r <= read_issue;
      read_d2_r <= read_d1_r;
      if (start) begin
        walk_active_r     <= 1'b1;
        walk_pool_r       <= search_index_r >= LIST_W'(DEVICES);
        walk_whole_r      <= start_release;
        walk_taken_r      <= 1'b0;
        walk_paced_r      <= start_fresh;
        walk_pool_index_r <= POOL_W'(search_index_r - LIST_W'(DEVICES));
        walk_list_r       <= search_index_r;
        search_start_r    <= search_index_r + 1'b1;
      end else if (restore || (i_walk_take && (out_node_r == walk_tail_r))) begin
        walk_active_r <= 1'b0;
      end
      if (i_walk_take) begin
        walk_taken_r <= 1'b1;
      end

      if (load) begin
        out_valid_r <= 1'b1;
      end else if (i_walk_take || restore) begin
        out_valid_r <= 1'b0;
      end

      // An arriving node waits while the current one is not taken
      if (load && next_valid_r && !start) begin
        next_valid_r <= read_d2_r;
      end else if (read_d2_r && !(load && !next_valid_r)) begin
        next_valid_r <= 1'b1;
      end

      // A restored walk drops its prefetch and the read in flight
      if (restore) begin
        next_valid_r <= 1'b0;
        read_d1_r    <= 1'b0;
        read_d2_r    <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_node_r <= load_node;
    end
    if (start) begin
      walk_tail_r <= tail_r[search_index_r];
    end
    if (read_d2_r && !(load && !next_valid_r && !start)) begin
      next_node_r <= arrived;
    end
  end

  // ---------------------------------------------------------------------------
  // Release and pace
  // ---------------------------------------------------------------------------

  // A device can leave a pool while its lanes wait there, for instance when
  // its link stalls with the pool full. The pool's list is then walked to
  // its end once, open or not. The same holds for the device list and the
  // pool list of a device that a queued lane has been moved away from.
  always_comb begin
    release_ask = '0;
    for (int unsigned d = 0; d < DEVICES; d++) begin
      release_ask[d] = i_moved && (i_moved_dev == LIST_W'(d));
    end
    for (int unsigned p = 0; p < MAX_POOLS; p++) begin
      release_ask[DEVICES+p] = i_leave[p] || (i_moved && (i_moved_pool == POOL_W'(p)));
    end

    release_nxt = release_r | release_ask;
    if (start) begin
      release_nxt[search_index_r] = release_ask[search_index_r];
    end

    start_release = release_r[search_index_r];
    start_fresh   = 1'b0;
    for (int unsigned p = 0; p < MAX_POOLS; p++) begin
      if (search_index_r == LIST_W'(DEVICES + p)) begin
        start_fresh = fresh_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r <= release_nxt;
    end
  end

  // Pace of the pool lists
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_r  <= '0;
      fresh_r <= '1;
    end else begin
      for (int unsigned p = 0; p < MAX_POOLS; p++) begin
        if (!i_open[p]) begin
          fresh_r[p] <= 1'b1;
        end else if (i_paced_issue && (i_paced_pool == POOL_W'(p))) begin
          fresh_r[p] <= 1'b0;
        end
        if (i_paced_issue && (i_paced_pool == POOL_W'(p))) begin
          pace_r[p] <= PACE_W'(POOL_PACE);
        end else if (pace_r[p] != '0) begin
          pace_r[p] <= pace_r[p] - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Heads, tails and links
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
    end else begin
      if (start) begin
        parked_r[search_index_r] <= 1'b0;
      end
      if (park_r) begin
        parked_r[park_list_r] <= 1'b1;
      end
      if (restore) begin
        parked_r[walk_list_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_r) begin
      tail_r[park_list_r] <= park_node_r;
      if (!parked_r[park_list_r]) begin
        head_r[park_list_r] <= park_node_r;
      end
    end
    if (restore) begin
      head_r[walk_list_r] <= out_node_r;
      if (!parked_r[walk_list_r]) begin
        tail_r[walk_list_r] <= walk_tail_r;
      end
    end
  end

  logic link_wr_en;
  logic [NODE_W-1:0] link_wr_addr;
  logic [NODE_W-1:0] link_wr_data;

  always_comb begin
    if (restore) begin
      link_wr_en   = parked_r[walk_list_r];
      link_wr_addr = walk_tail_r;
      link_wr_data = head_r[walk_list_r];
    end else begin
      link_wr_en   = park_r && parked_r[park_list_r];
      link_wr_addr = tail_r[park_list_r];
      link_wr_data = park_node_r;
    end
  end

  // Every load reads the links, also at the tail where the word goes unused,
  // which keeps the tail compare off the macro's read enable
  pk_ram_1r1w #(
    .WIDTH(NODE_W),
    .DEPTH(NODES)
  ) u_park_next (
    .i_clk    (i_clk),
    .i_wr_en  (link_wr_en),
    .i_wr_addr(link_wr_addr),
    .i_wr_data(link_wr_data),
    .i_rd_en  (load),
    .i_rd_addr(load_node),
    .o_rd_data(park_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_walk_keeps_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(walk_active_r && !out_valid_r && !next_valid_r && !read_d1_r && !read_d2_r))
  else $error("pk_ing_sched: parked list walk lost its place");

  a_restore_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restore |-> !(park_r || start || load))
  else $error("pk_ing_sched: walk put back while its list changes");

  // Lanes held in the park register, the lists and the walk, which the
  // parent's count of queued lanes reads
  int list_lanes_r [LISTS];
  int walk_lanes_r;
  int lanes_held;

  always_ff @(posedge i_clk) begin
    int lanes[LISTS];
    int walk;
    lanes = list_lanes_r;
    walk  = walk_lanes_r;
    if (start) begin
      walk                  = lanes[search_index_r];
      lanes[search_index_r] = 0;
    end
    if (i_walk_take) begin
      walk--;
    end
    if (restore) begin
      lanes[walk_list_r] += walk;
      walk = 0;
    end
    if (park_r) begin
      lanes[park_list_r]++;
    end
    if (!i_rst_n) begin
      lanes = '{default: 0};
      walk  = 0;
    end
    list_lanes_r <= lanes;
    walk_lanes_r <= walk;
  end

  always_comb begin
    lanes_held = int'(park_r) + walk_lanes_r;
    for (int unsigned list = 0; list < LISTS; list++) begin
      lanes_held += list_lanes_r[list];
    end
  end
`endif

endmodule

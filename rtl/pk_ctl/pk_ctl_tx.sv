// =============================================================================
// pk_ctl_tx.sv : control message coalescing and cell transmit
// =============================================================================

module pk_ctl_tx
  import pk_pkg::*;
#(
  parameter  build_t      BUILD           = BUILD_DEFAULT,
  parameter  int unsigned INPUTS          = 5,
  parameter  int unsigned SLOTS           = 4,
  parameter  int unsigned COALESCE_CYCLES = 8,
  localparam int unsigned DEVICES         = BUILD.devices,
  localparam int unsigned LINKS           = BUILD.links
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [DEV_W-1:0]              i_dev_id,
  input  logic [DEVICES-1:0]            i_synced,
  input  logic [DEVICES-1:0][EPOCH_W-1:0] i_tx_epoch,
  input  logic [DEVICES-1:0][LINKS-1:0] i_usable_links,

  // Message sources
  input  logic [INPUTS-1:0]             i_msg_valid,
  output logic [INPUTS-1:0]             o_msg_ready,
  input  peer_msg_t [INPUTS-1:0]        i_msg,

  // Cells to pk_ftx
  output logic                          o_ctrl_valid,
  input  logic                          i_ctrl_ready,
  output ctrl_cell_t                    o_ctrl,

  output logic                          o_cell_sent,
  output logic                          o_no_route
);

  // ---------------------------------------------------------------------------
  // Sizes and local types
  // ---------------------------------------------------------------------------

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned DEV_AW     = $clog2(DEVICES);
  localparam int unsigned IN_W       = (INPUTS > 1) ? $clog2(INPUTS) : 1;
  localparam int unsigned SLOT_IW    = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned COUNT_W    = $clog2(CTRL_MSGS_MAX + 1);
  localparam int unsigned AGE_W      = $clog2(COALESCE_CYCLES + 1);
  localparam int unsigned LINK_IDX_W = (LINKS > 1) ? $clog2(LINKS) : 1;
  localparam int unsigned MSG_AW     = $clog2(CTRL_MSGS_MAX);

  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(CTRL_MSGS_MAX);
  localparam logic [AGE_W-1:0]   AGE_LIMIT  = AGE_W'(COALESCE_CYCLES);

  typedef struct packed {
    logic [DEV_W-1:0]              dst;
    logic [COUNT_W-1:0]            count;
    ctrl_msg_t [CTRL_MSGS_MAX-1:0] msgs;
  } cell_entry_t;

  // ---------------------------------------------------------------------------
  // Source arbitration
  // ---------------------------------------------------------------------------

  logic                  arb_valid;
  logic [INPUTS-1:0]     arb_grant;
  logic [IN_W-1:0]       arb_index;
  logic                  arb_take;
  logic                  pick_in_ready;
  logic                  pick_ready;
  logic                  head_valid;
  peer_msg_t             head;
  logic                  head_pop;
  logic [SKID_CNT_W-1:0] pick_count;

  pk_rr_arb #(
    .N (INPUTS)
  ) u_arb (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_req     (i_msg_valid),
    .i_advance (arb_take),
    .o_valid   (arb_valid),
    .o_grant   (arb_grant),
    .o_index   (arb_index)
  );

  assign pick_ready  = i_rst_n && pick_in_ready;
  assign arb_take    = arb_valid && pick_ready;
  assign o_msg_ready = arb_grant & {INPUTS{pick_ready}};

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (SKID_DEPTH)
  ) u_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (arb_valid && i_rst_n),
    .o_ready (pick_in_ready),
    .i_data  (i_msg[arb_index]),
    .o_valid (head_valid),
    .i_ready (head_pop),
    .o_data  (head),
    .o_count (pick_count)
  );

  // ---------------------------------------------------------------------------
  // Peer filter
  // ---------------------------------------------------------------------------

  // Sync messages go to any known peer. Every other message needs a synced
  // peer and is dropped here otherwise, because the handshake state that
  // made it may change while it waits. A credit message stamped before a
  // full sync of its peer is dropped too, so that none follows the ack.
  logic head_known;
  logic head_sync;
  logic head_current;
  logic head_pass;
  logic want;

  assign head_known   = ({1'b0, head.peer} < (DEV_W + 1)'(DEVICES));
  assign head_sync    = (head.msg.msg_type == MSG_SYNC_REQ) || (head.msg.msg_type == MSG_SYNC_ACK);
  assign head_current = !msg_has_epoch(head.msg.msg_type) ||
                        (head.msg.reserved_port == 3'(i_tx_epoch[head.peer[DEV_AW-1:0]]));
  assign head_pass    = head_known && (head_sync || (i_synced[head.peer[DEV_AW-1:0]] && head_current));
  assign want       = head_valid && head_pass;

  // ---------------------------------------------------------------------------
  // Coalescing slots
  // ---------------------------------------------------------------------------

  logic [SLOTS-1:0]                         slot_valid_r;
  logic [SLOTS-1:0][DEV_W-1:0]              slot_dst_r;
  logic [SLOTS-1:0][COUNT_W-1:0]            slot_count_r;
  logic [SLOTS-1:0][AGE_W-1:0]              slot_age_r;
  ctrl_msg_t [SLOTS-1:0][CTRL_MSGS_MAX-1:0] slot_msgs_r;

  logic [SLOTS-1:0]   slot_match;
  logic [SLOTS-1:0]   slot_full;
  logic [SLOTS-1:0]   slot_expired;
  logic [SLOTS-1:0]   close_req;
  logic [SLOTS-1:0]   close_sel;
  logic [SLOT_IW-1:0] close_idx;
  logic               close_en;
  logic [SLOTS-1:0]   closing;
  logic               open_match;
  logic [SLOTS-1:0]   append_vec;
  logic [SLOTS-1:0]   alloc_sel;
  logic               need_slot;
  logic               force_close;
  logic               can_append;
  logic               can_alloc;
  logic               cell_in_ready;
  cell_entry_t        cell_in;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_match[s]   = slot_valid_r[s] && (slot_dst_r[s] == head.peer);
      slot_full[s]    = slot_valid_r[s] && (slot_count_r[s] == COUNT_FULL);
      slot_expired[s] = slot_valid_r[s] && (slot_age_r[s] >= AGE_LIMIT);
    end
  end

  // A forced close needs no look at the closing slot, because with every
  // slot taken nothing can open in this cycle anyway.
  assign need_slot   = want && !(|slot_match);
  assign force_close = need_slot && (&slot_valid_r);

  // Full slots close first, then expired ones, then any slot when a new
  // destination finds none free
  always_comb begin
    close_req = '0;
    if (|slot_full) begin
      close_req = slot_full;
    end else if (|slot_expired) begin
      close_req = slot_expired;
    end else if (force_close) begin
      close_req = slot_valid_r;
    end

    close_sel = '0;
    close_idx = '0;
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      if (close_req[s]) begin
        close_sel    = '0;
        close_sel[s] = 1'b1;
        close_idx    = SLOT_IW'(unsigned'(s));
      end
    end
  end

  assign close_en = cell_in_ready && (|close_req);

  // A message never joins a slot that is closing or full. When its slot
  // closes in this cycle, it opens a new slot at once, whose cell follows
  // the closed one. Behind a full slot that is not closing, it waits.
  assign closing    = close_sel & {SLOTS{close_en}};
  assign append_vec = slot_match & ~slot_full & ~closing;
  assign can_append = want && (|append_vec);
  assign open_match = |(slot_match & ~closing);

  always_comb begin
    alloc_sel = '0;
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      if (!slot_valid_r[s]) begin
        alloc_sel    = '0;
        alloc_sel[s] = 1'b1;
      end
    end
  end

  assign can_alloc = want && !open_match && (|alloc_sel);
  assign head_pop  = head_valid && (!head_pass || can_append || can_alloc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_count_r <= '0;
      slot_age_r   <= '0;
      slot_dst_r   <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (close_en && close_sel[s]) begin
          slot_valid_r[s] <= 1'b0;
        end else if (slot_valid_r[s] && (slot_age_r[s] != AGE_LIMIT)) begin
          slot_age_r[s] <= slot_age_r[s] + 1'b1;
        end

        if (can_append && append_vec[s]) begin
          slot_count_r[s] <= slot_count_r[s] + 1'b1;
        end

        if (can_alloc && alloc_sel[s]) begin
          slot_valid_r[s] <= 1'b1;
          slot_dst_r[s]   <= head.peer;
          slot_count_r[s] <= COUNT_W'(1);
          slot_age_r[s]   <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (can_append && append_vec[s]) begin
        slot_msgs_r[s][slot_count_r[s][MSG_AW-1:0]] <= head.msg;
      end
      if (can_alloc && alloc_sel[s]) begin
        slot_msgs_r[s][0] <= head.msg;
      end
    end
  end

  always_comb begin
    cell_in.dst   = slot_dst_r[close_idx];
    cell_in.count = slot_count_r[close_idx];
    cell_in.msgs  = slot_msgs_r[close_idx];
  end

  // ---------------------------------------------------------------------------
  // Closed cells
  // ---------------------------------------------------------------------------

  logic                  cell_valid;
  cell_entry_t           cell_head;
  logic                  cell_pop;
  logic [SKID_CNT_W-1:0] cells_count;

  pk_fifo #(
    .WIDTH ($bits(cell_entry_t)),
    .DEPTH (SKID_DEPTH)
  ) u_cells (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (close_en),
    .o_ready (cell_in_ready),
    .i_data  (cell_in),
    .o_valid (cell_valid),
    .i_ready (cell_pop),
    .o_data  (cell_head),
    .o_count (cells_count)
  );

  // ---------------------------------------------------------------------------
  // Link choice
  // ---------------------------------------------------------------------------

  // The search starts at the destination id modulo the link count and takes
  // the first usable link from there, so one destination keeps its link
  // while its link set is stable and destinations spread over the links.
  logic [DEVICES-1:0][LINK_IDX_W-1:0] start_link;
  logic [LINKS-1:0]                   cell_links;
  logic                               cell_own;
  logic                               cell_routable;
  logic                               link_valid;
  logic                               link_found;
  logic [LINK_IDX_W-1:0]              link_index;

  for (genvar d = 0; d < DEVICES; d++) begin : g_start
    assign start_link[d] = LINK_IDX_W'(d % LINKS);
  end

  assign cell_links    = i_usable_links[cell_head.dst[DEV_AW-1:0]];
  assign cell_own      = (cell_head.dst == i_dev_id);
  assign cell_routable = cell_own || (|cell_links);

  pk_find_next #(
    .N        (LINKS),
    .PIPELINE (0)
  ) u_link (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (cell_valid),
    .i_vec   (cell_links),
    .i_start (start_link[cell_head.dst[DEV_AW-1:0]]),
    .o_valid (link_valid),
    .o_found (link_found),
    .o_index (link_index)
  );

  // ---------------------------------------------------------------------------
  // Cell build and output register
  // ---------------------------------------------------------------------------

  logic       out_valid_r;
  ctrl_cell_t out_r;
  logic       out_load;
  logic       cell_drop;
  ctrl_cell_t cell_out;
  cell_hdr_t  cell_hdr;

  assign out_load  = cell_valid && cell_routable && (!out_valid_r || i_ctrl_ready);
  assign cell_drop = cell_valid && !cell_routable;
  assign cell_pop  = out_load || cell_drop;

  always_comb begin
    cell_hdr               = '0;
    cell_hdr.cell_type     = CELL_CTRL;
    cell_hdr.words         = 8'(CTRL_CELL_WORDS);
    cell_hdr.src_dev       = i_dev_id;
    cell_hdr.dst_dev       = cell_head.dst;
    cell_hdr.payload_bytes = 8'(cell_head.count);

    cell_out.data             = '0;
    cell_out.data[WORD_W-1:0] = cell_hdr;
    for (int unsigned m = 0; m < CTRL_MSGS_MAX; m++) begin
      if (COUNT_W'(m) < cell_head.count) begin
        cell_out.data[WORD_W+m*CTRL_MSG_W+:CTRL_MSG_W] = cell_head.msgs[m];
      end
    end
    cell_out.dst_dev = cell_head.dst;
    cell_out.link    = '0;
    cell_out.link[LINK_IDX_W-1:0] = link_index;
    if (cell_own) begin
      cell_out.link = LOOPBACK_LINK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (i_ctrl_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r <= cell_out;
    end
  end

  assign o_ctrl_valid = i_rst_n && out_valid_r;
  assign o_ctrl       = out_r;
  assign o_cell_sent  = o_ctrl_valid && i_ctrl_ready;
  assign o_no_route   = cell_drop;

  // verilator lint_off UNUSEDSIGNAL
  // The search is combinational, so its valid echoes the request, and
  // queue room is taken from the ready outputs
  logic unused;
  assign unused = ^{link_valid, pick_count, cells_count};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ctrl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctrl_valid && !i_ctrl_ready) |=> (o_ctrl_valid && $stable(o_ctrl)))
  else $error("pk_ctl_tx: control cell changed while stalled");

  for (genvar i = 0; i < INPUTS; i++) begin : g_input_checks
    a_input_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_msg_valid[i] && !o_msg_ready[i]) |=> (i_msg_valid[i] && $stable(i_msg[i])))
    else $error("pk_ctl_tx: message source changed while stalled");
  end

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_msg_ready))
  else $error("pk_ctl_tx: two sources taken in one cycle");

  a_link_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_load && !cell_own) |-> (link_found && cell_links[link_index]))
  else $error("pk_ctl_tx: cell sent on a link that is not usable");

  a_cell_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_valid |-> ((cell_head.count != '0) && (cell_head.count <= COUNT_FULL)))
  else $error("pk_ctl_tx: cell with a bad message count");

  // Data-side messages leave only toward a synced peer
  a_data_to_synced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (can_append || can_alloc) |-> (head_sync || i_synced[head.peer[DEV_AW-1:0]]))
  else $error("pk_ctl_tx: message queued for a peer that is not synced");

  a_credit_epoch_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((can_append || can_alloc) && msg_has_epoch(head.msg.msg_type)) |->
      (head.msg.reserved_port == 3'(i_tx_epoch[head.peer[DEV_AW-1:0]])))
  else $error("pk_ctl_tx: credit message queued with an epoch of an ended session");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[s] |-> ((slot_count_r[s] != '0) && (slot_count_r[s] <= COUNT_FULL)))
    else $error("pk_ctl_tx: slot message count out of range");

    for (genvar o = s + 1; o < SLOTS; o++) begin : g_pair
      a_one_slot_per_destination :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (slot_valid_r[s] && slot_valid_r[o]) |-> (slot_dst_r[s] != slot_dst_r[o]))
      else $error("pk_ctl_tx: two open slots for one destination");
    end
  end
`endif

endmodule

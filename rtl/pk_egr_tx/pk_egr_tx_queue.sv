// =============================================================================
// pk_egr_tx_queue.sv : egress port and class queues with selection
// =============================================================================

module pk_egr_tx_queue
  import pk_pkg::*;
#(
  parameter int unsigned PAGES = 1024,
  localparam int unsigned PG_W = $clog2(PAGES),
  localparam int unsigned QID_W = PORT_W + TC_W,
  localparam int unsigned PKT_DESC_W = LEN_W + SYSPORT_W + PG_W
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_enq_valid,
  input  logic [     QID_W-1:0] i_enq_qid,
  input  logic [      PG_W-1:0] i_enq_page,
  input  logic                  i_desc_wr_valid,
  input  logic [      PG_W-1:0] i_desc_wr_page,
  input  logic [PKT_DESC_W-1:0] i_desc_wr_data,
  input  logic [ EGR_PORTS-1:0] i_xoff,
  output logic                  o_pkt_valid,
  input  logic                  i_pkt_ready,
  output logic [      PG_W-1:0] o_pkt_head,
  output logic [      PG_W-1:0] o_pkt_second,
  output logic [     LEN_W-1:0] o_pkt_length,
  output logic [ SYSPORT_W-1:0] o_pkt_src,
  output logic [    PORT_W-1:0] o_pkt_port,
  output logic [      TC_W-1:0] o_pkt_tc,
  output logic                  o_pkt_listed,
  input  logic                  i_start_valid,
  input  logic                  i_start_listed,
  input  logic [    PORT_W-1:0] i_start_port,
  input  logic                  i_hold_valid,
  input  logic                  i_hold_listed,
  input  logic [    PORT_W-1:0] i_hold_port,
  input  logic [      TC_W-1:0] i_hold_tc,
  input  logic [      PG_W-1:0] i_hold_page,
  output logic [ EGR_PORTS-1:0] o_held,
  output logic                  o_init_done
);

  localparam int unsigned QUEUES = EGR_PORTS * CLASSES;
  localparam int unsigned CNT_W = PG_W + 1;
  localparam int unsigned PKT_DEPTH = 7;
  localparam int unsigned PKT_W = PG_W + PKT_DESC_W + QID_W + 1;
  localparam int unsigned PKT_CNT_W = $clog2(PKT_DEPTH + 1);
  localparam int unsigned SUB_W = QID_W + 1;
  localparam int unsigned HELD_DEPTH = 8;
  localparam int unsigned HELD_PTR_W = $clog2(HELD_DEPTH);
  localparam int unsigned HELD_CNT_W = $clog2(HELD_DEPTH + 1);
  localparam int unsigned LEVEL_W = 3;
  localparam logic [LEVEL_W-1:0] LEVEL_TOP = '1;

  // One-hot of a queue from its port and class decoded apart
  function automatic logic [QUEUES-1:0] queue_onehot(logic [QID_W-1:0] qid);
    logic [EGR_PORTS-1:0] port_hot;
    logic [  CLASSES-1:0] class_hot;
    port_hot  = '0;
    class_hot = '0;
    port_hot[qid[QID_W-1:TC_W]] = 1'b1;
    class_hot[qid[TC_W-1:0]]    = 1'b1;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      queue_onehot[q] = port_hot[q/CLASSES] && class_hot[q%CLASSES];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Queue flags
  // ---------------------------------------------------------------------------

  // Each queue is two sub-lists that take packets in turn, so a sub-list is
  // popped at most every other cycle. A short level per queue, read all at
  // once by the selection, stays in flops. Exact counts, heads and tails are
  // RAMs.
  logic [QUEUES-1:0][LEVEL_W-1:0] level_r;
  logic [QUEUES-1:0]              nonempty;
  logic [QUEUES-1:0]              le1;
  logic [QUEUES-1:0]              le2;

  // Enqueue as the queues take it, two cycles after it arrives
  logic             enq_valid;
  logic [QID_W-1:0] enq_qid;
  logic [ PG_W-1:0] enq_page;
  logic             enq_par;

  // Per-port held list: packets that reached the reader while the port was
  // in xoff, oldest first, sent before anything else of the port
  logic [EGR_PORTS-1:0][HELD_CNT_W-1:0] held_count_r;
  logic [EGR_PORTS-1:0][HELD_PTR_W-1:0] held_rd_r;
  logic [EGR_PORTS-1:0][HELD_PTR_W-1:0] held_wr_r;
  logic [EGR_PORTS-1:0]                 held_busy_r;
  logic [EGR_PORTS-1:0]                 held_any_r;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  // Pop pipeline stage
  typedef struct packed {
    logic             held;
    logic             fix;
    logic [SUB_W-1:0] sub;
    logic             same;
    logic             last;
    logic             tag;
    logic             fwd_valid;
    logic [ PG_W-1:0] fwd;
    logic [ PG_W-1:0] head;
    logic [ TC_W-1:0] tc;
  } stage_t;

  stage_t [5:1] stage_r;

  logic [EGR_PORTS-1:0]              port_req;
  logic [EGR_PORTS-1:0][CLASSES-1:0] top_onehot;
  logic [EGR_PORTS-1:0][   TC_W-1:0] top_tc;
  logic                              arb_valid;
  logic [EGR_PORTS-1:0]              arb_grant;
  logic [   PORT_W-1:0]              arb_index;
  logic                              pop;
  logic                              held_pop;
  logic                              queue_pop;
  logic [    QID_W-1:0]              deq_qid;
  logic [   QUEUES-1:0]              deq_hit;
  logic [   QUEUES-1:0]              enq_hit;
  logic [PKT_CNT_W-1:0]              pkt_count;
  logic [PKT_CNT_W-1:0]              pkt_reserved;
  logic [          5:1]              stage_valid_r;

  // A port with held packets offers them one at a time and nothing else
  always_comb begin
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      port_req[port] = !i_xoff[port] && (held_any_r[port] ? !held_busy_r[port] :
                                         (|nonempty[port*CLASSES+:CLASSES]));
      top_onehot[port] = '0;
      top_tc[port] = '0;
      for (int unsigned tc = 0; tc < CLASSES; tc++) begin
        if (nonempty[port*CLASSES+tc]) begin
          top_onehot[port]     = '0;
          top_onehot[port][tc] = 1'b1;
          top_tc[port]         = TC_W'(tc);
        end
      end
    end
  end

  pk_rr_arb #(
    .N(EGR_PORTS)
  ) u_port_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (port_req),
    .i_advance(pop),
    .o_valid  (arb_valid),
    .o_grant  (arb_grant),
    .o_index  (arb_index)
  );

  // Packets in the pop pipeline hold their place in the packet FIFO
  always_comb begin
    pkt_reserved = pkt_count;
    for (int unsigned stage = 1; stage <= 5; stage++) begin
      pkt_reserved = pkt_reserved + PKT_CNT_W'(stage_valid_r[stage]);
    end
  end

  assign pop       = arb_valid && (pkt_reserved < PKT_CNT_W'(PKT_DEPTH));
  assign held_pop  = pop && |(arb_grant & held_any_r);
  assign queue_pop = pop && !held_pop;
  assign deq_qid   = {arb_index, top_tc[arb_index]};

  always_comb begin
    enq_hit = enq_valid ? queue_onehot(enq_qid) : '0;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      deq_hit[q] = queue_pop && arb_grant[q/CLASSES] && top_onehot[q/CLASSES][q%CLASSES];
    end
  end

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------

  // The level of a queue is its packet count up to six. The top level means
  // seven or more, and a pop at the top level keeps it there and asks the
  // exact count, which comes back at S4 and sets the level. At most four pops
  // of a queue are unresolved at a time, so a queue at the top level holds at
  // least three packets and the flags below are exact.
  logic [QUEUES-1:0] at_top;
  logic              fix_valid;
  logic [ QID_W-1:0] fix_qid;
  logic [LEVEL_W-1:0] fix_level;

  logic [QUEUES-1:0] fix_hit;

  assign fix_hit = fix_valid ? queue_onehot(fix_qid) : '0;

  logic [QUEUES-1:0][LEVEL_W-1:0] level_cur;
  logic [QUEUES-1:0]              at_top_cur;

  // The level of the cycle's fix, before this cycle's operations. The fix is
  // selected from registers, so the late pop select only steps the level.
  always_comb begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      nonempty[q]   = (level_r[q] != '0);
      le1[q]        = (level_r[q] <= LEVEL_W'(1'b1));
      le2[q]        = (level_r[q] <= LEVEL_W'(2'd2));
      at_top[q]     = (level_r[q] == LEVEL_TOP);
      level_cur[q]  = fix_hit[q] ? fix_level : level_r[q];
      at_top_cur[q] = (level_cur[q] == LEVEL_TOP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r   <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        if (enq_hit[q] && !deq_hit[q] && !at_top_cur[q]) begin
          level_r[q] <= level_cur[q] + 1'b1;
        end else if (deq_hit[q] && !enq_hit[q] && !at_top_cur[q]) begin
          level_r[q] <= level_cur[q] - 1'b1;
        end else begin
          level_r[q] <= level_cur[q];
        end
      end
    end
  end

  // Exact counts as wrapping totals of enqueues and pops, each in its own
  // read-modify-write pipeline. The enqueue totals are kept twice, so the pop
  // side has a read port of its own.
  logic             tot_enq_c_valid_r;
  logic             tot_enq_d_valid_r;
  logic [QID_W-1:0] tot_enq_c_qid_r;
  logic [QID_W-1:0] tot_enq_d_qid_r;
  logic [CNT_W-1:0] tot_enq_ram_rd;
  logic [CNT_W-1:0] tot_enq_old;
  logic [CNT_W-1:0] tot_enq_new;
  logic [CNT_W-1:0] tot_enq_copy;
  logic             tot_enq_w1_valid_r;
  logic [QID_W-1:0] tot_enq_w1_qid_r;
  logic [CNT_W-1:0] tot_enq_w1_r;
  logic             tot_enq_w2_valid_r;
  logic [QID_W-1:0] tot_enq_w2_qid_r;
  logic [CNT_W-1:0] tot_enq_w2_r;
  logic [  2:1]     enq_hist_valid_r;
  logic [QID_W-1:0] enq_hist_qid_r [2:1];
  logic [ PG_W-1:0] enq_page_c_r;
  logic [ PG_W-1:0] enq_page_d_r;

  always_comb begin
    tot_enq_old = tot_enq_ram_rd;
    if (tot_enq_w2_valid_r && (tot_enq_w2_qid_r == tot_enq_d_qid_r)) begin
      tot_enq_old = tot_enq_w2_r;
    end
    if (tot_enq_w1_valid_r && (tot_enq_w1_qid_r == tot_enq_d_qid_r)) begin
      tot_enq_old = tot_enq_w1_r;
    end
    tot_enq_new = tot_enq_old + 1'b1;
  end

  // An enqueue is taken by the queues when its total is known, because the
  // low bit of the total selects its sub-list. Its level step and its total
  // write then fall in the same cycle.
  assign enq_valid = tot_enq_d_valid_r;
  assign enq_qid   = tot_enq_d_qid_r;
  assign enq_page  = enq_page_d_r;
  assign enq_par   = tot_enq_old[0];

  // The totals RAMs are cleared after reset, and no packet arrives before
  // the walk ends, because a queue's count is the difference of its totals.
  logic              clear_busy_r;
  logic [QID_W-1:0]  clear_qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b1;
      clear_qid_r  <= '0;
    end else if (clear_busy_r) begin
      clear_qid_r <= clear_qid_r + 1'b1;
      if (clear_qid_r == QID_W'(QUEUES - 1)) begin
        clear_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !clear_busy_r;

  logic             tot_enq_wr;
  logic [QID_W-1:0] tot_enq_wr_qid;
  logic [CNT_W-1:0] tot_enq_wr_data;

  assign tot_enq_wr      = tot_enq_d_valid_r || clear_busy_r;
  assign tot_enq_wr_qid  = clear_busy_r ? clear_qid_r : tot_enq_d_qid_r;
  assign tot_enq_wr_data = clear_busy_r ? '0 : tot_enq_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tot_enq_c_valid_r  <= 1'b0;
      tot_enq_d_valid_r  <= 1'b0;
      tot_enq_w1_valid_r <= 1'b0;
      tot_enq_w2_valid_r <= 1'b0;
      enq_hist_valid_r   <= '0;
    end else begin
      tot_enq_c_valid_r  <= i_enq_valid;
      tot_enq_d_valid_r  <= tot_enq_c_valid_r;
      tot_enq_w1_valid_r <= tot_enq_d_valid_r;
      tot_enq_w2_valid_r <= tot_enq_w1_valid_r;
      enq_hist_valid_r   <= {enq_hist_valid_r[1], enq_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tot_enq_c_qid_r   <= i_enq_qid;
    tot_enq_d_qid_r   <= tot_enq_c_qid_r;
    tot_enq_w1_qid_r  <= tot_enq_d_qid_r;
    tot_enq_w1_r      <= tot_enq_new;
    tot_enq_w2_qid_r  <= tot_enq_w1_qid_r;
    tot_enq_w2_r      <= tot_enq_w1_r;
    enq_hist_qid_r[1] <= enq_qid;
    enq_hist_qid_r[2] <= enq_hist_qid_r[1];
    enq_page_c_r      <= i_enq_page;
    enq_page_d_r      <= enq_page_c_r;
  end

  pk_ram_1r1w #(
    .WIDTH       (CNT_W),
    .DEPTH       (QUEUES),
    .FORCE_MACROS(1'b1)
  ) u_enq_total_ram (
    .i_clk    (i_clk),
    .i_wr_en  (tot_enq_wr),
    .i_wr_addr(tot_enq_wr_qid),
    .i_wr_data(tot_enq_wr_data),
    .i_rd_en  (i_enq_valid),
    .i_rd_addr(i_enq_qid),
    .o_rd_data(tot_enq_ram_rd)
  );

  // Pop side: totals of pops, and the copy of the enqueue totals
  logic             pop_s1;
  logic [QID_W-1:0] pop_s1_qid;
  logic [QID_W-1:0] pop_s3_qid;
  logic [CNT_W-1:0] tot_deq_ram_rd;
  logic [CNT_W-1:0] tot_deq_old;
  logic [CNT_W-1:0] tot_deq_new;
  logic             tot_deq_w1_valid_r;
  logic [QID_W-1:0] tot_deq_w1_qid_r;
  logic [CNT_W-1:0] tot_deq_w1_r;
  logic             tot_deq_w2_valid_r;
  logic [QID_W-1:0] tot_deq_w2_qid_r;
  logic [CNT_W-1:0] tot_deq_w2_r;
  logic             pop_s3;
  logic [CNT_W-1:0] enq_later;
  logic [CNT_W-1:0] deq_later;
  logic [CNT_W-1:0] exact;

  assign pop_s1     = stage_valid_r[1] && !stage_r[1].held;
  assign pop_s1_qid = stage_r[1].sub[SUB_W-1:1];
  assign pop_s3     = stage_valid_r[3] && !stage_r[3].held;
  assign pop_s3_qid = stage_r[3].sub[SUB_W-1:1];

  pk_ram_1r1w #(
    .WIDTH       (CNT_W),
    .DEPTH       (QUEUES),
    .FORCE_MACROS(1'b1)
  ) u_deq_total_ram (
    .i_clk    (i_clk),
    .i_wr_en  (pop_s3 || clear_busy_r),
    .i_wr_addr(clear_busy_r ? clear_qid_r : pop_s3_qid),
    .i_wr_data(clear_busy_r ? '0 : tot_deq_new),
    .i_rd_en  (pop_s1),
    .i_rd_addr(pop_s1_qid),
    .o_rd_data(tot_deq_ram_rd)
  );

  pk_ram_1r1w #(
    .WIDTH       (CNT_W),
    .DEPTH       (QUEUES),
    .FORCE_MACROS(1'b1)
  ) u_enq_total_copy_ram (
    .i_clk    (i_clk),
    .i_wr_en  (tot_enq_wr),
    .i_wr_addr(tot_enq_wr_qid),
    .i_wr_data(tot_enq_wr_data),
    .i_rd_en  (pop_s1),
    .i_rd_addr(pop_s1_qid),
    .o_rd_data(tot_enq_copy)
  );

  // The copy read at S1 misses the enqueues taken from two cycles before S3 on,
  // and the new pop total misses the pops behind this one. S3 takes the
  // difference up to the cycle before, from registers only. S4 adds the
  // operations of the S3 cycle, and the level logic applies those of the S4
  // cycle, so no late select enters the arithmetic.
  logic             fix_s4_r;
  logic [QID_W-1:0] fix_s4_qid_r;
  logic [CNT_W-1:0] diff_r;
  logic             s3_enq;
  logic             s3_deq;

  always_comb begin
    tot_deq_old = tot_deq_ram_rd;
    if (tot_deq_w2_valid_r && (tot_deq_w2_qid_r == pop_s3_qid)) begin
      tot_deq_old = tot_deq_w2_r;
    end
    if (tot_deq_w1_valid_r && (tot_deq_w1_qid_r == pop_s3_qid)) begin
      tot_deq_old = tot_deq_w1_r;
    end
    tot_deq_new = tot_deq_old + 1'b1;

    enq_later = '0;
    for (int unsigned age = 1; age <= 2; age++) begin
      enq_later = enq_later + CNT_W'(enq_hist_valid_r[age] && (enq_hist_qid_r[age] == pop_s3_qid));
    end
    deq_later = CNT_W'(1'b1) + CNT_W'(pop_s1 && (pop_s1_qid == pop_s3_qid)) +
                CNT_W'(stage_valid_r[2] && !stage_r[2].held &&
                       (stage_r[2].sub[SUB_W-1:1] == pop_s3_qid));
    exact = (tot_enq_copy + enq_later) - (tot_deq_old + deq_later);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_s4_r <= 1'b0;
    end else begin
      fix_s4_r <= pop_s3 && stage_r[3].fix;
    end
  end

  always_ff @(posedge i_clk) begin
    fix_s4_qid_r <= pop_s3_qid;
    diff_r       <= exact;
  end

  // Level from the difference and the S3 cycle's enqueue and pop, which
  // are the newest history entry and S1 now
  assign s3_enq = enq_hist_valid_r[1] && (enq_hist_qid_r[1] == fix_s4_qid_r);
  assign s3_deq = pop_s1 && (pop_s1_qid == fix_s4_qid_r);

  always_comb begin
    if (s3_enq && !s3_deq) begin
      fix_level = (diff_r[CNT_W-1:3] != '0) || (diff_r[2:0] >= 3'd6) ? LEVEL_TOP :
                  LEVEL_W'(diff_r[2:0] + 3'd1);
    end else if (s3_deq && !s3_enq) begin
      fix_level = (diff_r[CNT_W-1:3] != '0) ? LEVEL_TOP : LEVEL_W'(diff_r[2:0] - 3'd1);
    end else begin
      fix_level = (diff_r[CNT_W-1:3] != '0) || (diff_r[2:0] == 3'd7) ? LEVEL_TOP :
                  LEVEL_W'(diff_r[2:0]);
    end
  end

  assign fix_valid = fix_s4_r;
  assign fix_qid   = fix_s4_qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tot_deq_w1_valid_r <= 1'b0;
      tot_deq_w2_valid_r <= 1'b0;
    end else begin
      tot_deq_w1_valid_r <= pop_s3;
      tot_deq_w2_valid_r <= tot_deq_w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tot_deq_w1_qid_r <= pop_s3_qid;
    tot_deq_w1_r     <= tot_deq_new;
    tot_deq_w2_qid_r <= tot_deq_w1_qid_r;
    tot_deq_w2_r     <= tot_deq_w1_r;
  end

  // ---------------------------------------------------------------------------
  // Enqueue: tail and head RAMs
  // ---------------------------------------------------------------------------

  // The old tail is read and the new one written in the same cycle, which
  // returns the old word. The link into the old tail is written two cycles
  // later, before any pop of the sub-list can read it.
  logic [SUB_W-1:0] enq_sub_addr;
  logic [ PG_W-1:0] old_tail;
  logic             e1_valid_r;
  logic [SUB_W-1:0] e1_sub_r;
  logic [ PG_W-1:0] e1_page_r;
  logic             e2_valid_r;
  logic             e2_link_r;
  logic [ PG_W-1:0] e2_page_r;
  logic             enq_to_empty;

  assign enq_sub_addr = {enq_qid, enq_par};

  pk_ram_1r1w #(
    .WIDTH(PG_W),
    .DEPTH(2 * QUEUES)
  ) u_tail_ram (
    .i_clk    (i_clk),
    .i_wr_en  (enq_valid),
    .i_wr_addr(enq_sub_addr),
    .i_wr_data(enq_page),
    .i_rd_en  (enq_valid),
    .i_rd_addr(enq_sub_addr),
    .o_rd_data(old_tail)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= enq_valid;
      e2_valid_r <= e1_valid_r;
    end
  end

  // An enqueue finds its sub-list empty when the queue holds at most two
  // packets after this cycle's enqueue and pop, or one without a pop.
  assign enq_to_empty = le2[e1_sub_r[SUB_W-1:1]];

  always_ff @(posedge i_clk) begin
    e1_sub_r  <= enq_sub_addr;
    e1_page_r <= enq_page;
    e2_link_r <= e1_valid_r && !enq_to_empty;
    e2_page_r <= e1_page_r;
  end

  // Head of a sub-list that an enqueue filled, and which RAM holds each head.
  // Every head word carries a tag, and the enqueue RAM holds the current head
  // while its tag differs from the pop RAM's. An enqueue into an empty
  // sub-list writes the inverse of the pop tag, and a pop that writes a head
  // copies the enqueue tag it read at S1, which no enqueue can have changed
  // since. A copy of the pop tags gives the enqueue a read port of its own,
  // read with the enqueue total. It misses the pop writes of the two cycles
  // before the enqueue takes its head, which are forwarded.
  logic                   head_enq_wr;
  logic                   head_pop_wr;
  logic [      SUB_W-1:0] head_pop_addr;
  logic [       PG_W-1:0] head_pop_data;
  logic                   head_pop_tag;
  logic [            1:0] pop_tag_copy;
  logic                   enq_pop_tag;
  logic                   pop_wr1_valid_r;
  logic [      SUB_W-1:0] pop_wr1_sub_r;
  logic                   pop_wr1_tag_r;
  logic                   pop_wr2_valid_r;
  logic [      SUB_W-1:0] pop_wr2_sub_r;
  logic                   pop_wr2_tag_r;

  assign head_enq_wr = e1_valid_r && enq_to_empty;

  always_comb begin
    enq_pop_tag = pop_tag_copy[e1_sub_r[0]];
    if (pop_wr2_valid_r && (pop_wr2_sub_r == e1_sub_r)) begin
      enq_pop_tag = pop_wr2_tag_r;
    end
    if (pop_wr1_valid_r && (pop_wr1_sub_r == e1_sub_r)) begin
      enq_pop_tag = pop_wr1_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_wr1_valid_r <= 1'b0;
      pop_wr2_valid_r <= 1'b0;
    end else begin
      pop_wr1_valid_r <= head_pop_wr;
      pop_wr2_valid_r <= pop_wr1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pop_wr1_sub_r <= head_pop_addr;
    pop_wr1_tag_r <= head_pop_tag;
    pop_wr2_sub_r <= pop_wr1_sub_r;
    pop_wr2_tag_r <= pop_wr1_tag_r;
  end

  // ---------------------------------------------------------------------------
  // Pop pipeline
  // ---------------------------------------------------------------------------

  // S1 reads the heads of both sub-lists, S3 picks the head and reads its
  // next pointer and descriptor, S5 has both. The sub-list of a pop is the
  // low bit of its queue's pop total, known at S3. A pop hands its next
  // pointer to the following pop of its sub-list still in S1 to S3, and
  // writes it to the head RAM only when there is none.

  stage_t       s1_in;
  logic   [1:0][PG_W:0]   head_enq_rd;
  logic   [1:0][PG_W:0]   head_pop_rd;
  logic                    s3_par;
  logic   [PG_W-1:0] next_rd_data;
  logic   [PKT_DESC_W-1:0] desc_rd_data;
  logic   [TC_W+PG_W-1:0]  held_rd_data;
  logic                    s3_next_rd;
  logic   [PG_W-1:0]       s3_head;
  logic   [TC_W-1:0]       s3_tc;
  logic                    s5_advance;
  logic   [3:1]            fwd_hit;
  logic   [4:1]            same_queue;

  always_comb begin
    s1_in           = '0;
    s1_in.held      = held_pop;
    s1_in.fix       = queue_pop && |(deq_hit & at_top_cur);
    s1_in.sub       = {deq_qid, 1'b0};
    s1_in.same      = enq_valid && queue_pop && (enq_qid == deq_qid);
    s1_in.tc        = top_tc[arb_index];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[4:1], pop};
    end
  end

  // Forward to the oldest younger pop of the same sub-list. Pops of a queue
  // take its sub-lists in turn, so a younger pop of the S5 queue is on the
  // same sub-list when an odd number of pops of that queue lie between.
  assign s5_advance = stage_valid_r[5] && !stage_r[5].held && !stage_r[5].last;

  always_comb begin
    for (int unsigned stage = 1; stage <= 4; stage++) begin
      same_queue[stage] = stage_valid_r[stage] && !stage_r[stage].held &&
                          (stage_r[stage].sub[SUB_W-1:1] == stage_r[5].sub[SUB_W-1:1]);
    end
    fwd_hit[3] = s5_advance && same_queue[3] && same_queue[4];
    fwd_hit[2] = s5_advance && same_queue[2] && (same_queue[3] ^ same_queue[4]);
    fwd_hit[1] = s5_advance && same_queue[1] && (same_queue[2] ^ same_queue[3] ^ same_queue[4]);
  end

  assign head_pop_wr   = s5_advance && (fwd_hit == '0);
  assign head_pop_addr = stage_r[5].sub;
  assign head_pop_data = next_rd_data;
  assign head_pop_tag  = stage_r[5].tag;

  always_ff @(posedge i_clk) begin
    stage_r[1] <= s1_in;

    stage_r[2]          <= stage_r[1];
    stage_r[2].last     <= stage_r[1].same ? le2[stage_r[1].sub[SUB_W-1:1]] :
                                             le1[stage_r[1].sub[SUB_W-1:1]];
    if (fwd_hit[1] && !fwd_hit[2] && !fwd_hit[3]) begin
      stage_r[2].fwd_valid <= 1'b1;
      stage_r[2].fwd       <= next_rd_data;
    end

    stage_r[3] <= stage_r[2];
    if (fwd_hit[2] && !fwd_hit[3]) begin
      stage_r[3].fwd_valid <= 1'b1;
      stage_r[3].fwd       <= next_rd_data;
    end

    stage_r[4]        <= stage_r[3];
    stage_r[4].sub[0] <= s3_par;
    stage_r[4].tag    <= head_enq_rd[s3_par][PG_W];
    stage_r[4].head   <= s3_head;
    stage_r[4].tc   <= s3_tc;

    stage_r[5] <= stage_r[4];
  end

  // Heads by sub-list, so that S1 can read both before the sub-list is known.
  // The pop RAMs and the tag copies are cleared with the totals.
  for (genvar par = 0; par < 2; par++) begin : g_head
    localparam logic PARITY = (par != 0);

    logic             pop_wr;
    logic [QID_W-1:0] pop_wr_qid;

    assign pop_wr     = clear_busy_r || (head_pop_wr && (head_pop_addr[0] == PARITY));
    assign pop_wr_qid = clear_busy_r ? clear_qid_r : head_pop_addr[SUB_W-1:1];

    pk_ram_1r1w #(
      .WIDTH       (PG_W + 1),
      .DEPTH       (QUEUES),
      .FORCE_MACROS(1'b1)
    ) u_head_enq_ram (
      .i_clk    (i_clk),
      .i_wr_en  (head_enq_wr && (e1_sub_r[0] == PARITY)),
      .i_wr_addr(e1_sub_r[SUB_W-1:1]),
      .i_wr_data({!enq_pop_tag, e1_page_r}),
      .i_rd_en  (stage_valid_r[1]),
      .i_rd_addr(stage_r[1].sub[SUB_W-1:1]),
      .o_rd_data(head_enq_rd[par])
    );

    pk_ram_1r1w #(
      .WIDTH       (PG_W + 1),
      .DEPTH       (QUEUES),
      .FORCE_MACROS(1'b1)
    ) u_head_pop_ram (
      .i_clk    (i_clk),
      .i_wr_en  (pop_wr),
      .i_wr_addr(pop_wr_qid),
      .i_wr_data(clear_busy_r ? '0 : {head_pop_tag, head_pop_data}),
      .i_rd_en  (stage_valid_r[1]),
      .i_rd_addr(stage_r[1].sub[SUB_W-1:1]),
      .o_rd_data(head_pop_rd[par])
    );

    pk_ram_1r1w #(
      .WIDTH       (1),
      .DEPTH       (QUEUES),
      .FORCE_MACROS(1'b1)
    ) u_pop_tag_ram (
      .i_clk    (i_clk),
      .i_wr_en  (pop_wr),
      .i_wr_addr(pop_wr_qid),
      .i_wr_data(!clear_busy_r && head_pop_tag),
      .i_rd_en  (tot_enq_c_valid_r),
      .i_rd_addr(tot_enq_c_qid_r),
      .o_rd_data(pop_tag_copy[par])
    );
  end

  // Head at S3: the next pointer returning now, one handed on earlier, or a
  // RAM word. Held packets come from the held list.
  always_comb begin
    if (stage_r[3].held) begin
      s3_head = held_rd_data[PG_W-1:0];
      s3_tc   = held_rd_data[PG_W+:TC_W];
    end else begin
      s3_tc = stage_r[3].tc;
      if (fwd_hit[3]) begin
        s3_head = next_rd_data;
      end else if (stage_r[3].fwd_valid) begin
        s3_head = stage_r[3].fwd;
      end else if (head_enq_rd[s3_par][PG_W] != head_pop_rd[s3_par][PG_W]) begin
        s3_head = head_enq_rd[s3_par][PG_W-1:0];
      end else begin
        s3_head = head_pop_rd[s3_par][PG_W-1:0];
      end
    end
  end

  // The pops of a queue before this one, counted in its total, give its sub-list
  assign s3_par     = tot_deq_old[0];
  assign s3_next_rd = stage_valid_r[3] && !stage_r[3].held && !stage_r[3].last;

  pk_ram_1r1w #(
    .WIDTH(PG_W),
    .DEPTH(PAGES)
  ) u_pkt_next_ram (
    .i_clk    (i_clk),
    .i_wr_en  (e2_valid_r && e2_link_r),
    .i_wr_addr(old_tail),
    .i_wr_data(e2_page_r),
    .i_rd_en  (s3_next_rd),
    .i_rd_addr(s3_head),
    .o_rd_data(next_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(PKT_DESC_W),
    .DEPTH(PAGES)
  ) u_desc_ram (
    .i_clk    (i_clk),
    .i_wr_en  (i_desc_wr_valid),
    .i_wr_addr(i_desc_wr_page),
    .i_wr_data(i_desc_wr_data),
    .i_rd_en  (stage_valid_r[3]),
    .i_rd_addr(s3_head),
    .o_rd_data(desc_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Held lists
  // ---------------------------------------------------------------------------

  // A packet the reader holds back is appended, or, when it came from the
  // list, stays at its head. The list entry goes when the packet starts.
  logic                                 held_wr;
  logic [PORT_W+HELD_PTR_W-1:0]         held_wr_addr;
  logic [PORT_W+HELD_PTR_W-1:0]         held_rd_addr;

  assign held_wr      = i_hold_valid && !i_hold_listed;
  assign held_wr_addr = {i_hold_port, held_wr_r[i_hold_port]};
  assign held_rd_addr = {stage_r[1].sub[SUB_W-1-:PORT_W], held_rd_r[stage_r[1].sub[SUB_W-1-:PORT_W]]};

  pk_ram_1r1w #(
    .WIDTH       (TC_W + PG_W),
    .DEPTH       (EGR_PORTS * HELD_DEPTH),
    .FORCE_MACROS(1'b1)
  ) u_held_ram (
    .i_clk    (i_clk),
    .i_wr_en  (held_wr),
    .i_wr_addr(held_wr_addr),
    .i_wr_data({i_hold_tc, i_hold_page}),
    .i_rd_en  (stage_valid_r[1] && stage_r[1].held),
    .i_rd_addr(held_rd_addr),
    .o_rd_data(held_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_count_r <= '0;
      held_rd_r    <= '0;
      held_wr_r    <= '0;
      held_busy_r  <= '0;
      held_any_r   <= '0;
    end else begin
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        logic append;
        logic remove;
        append = held_wr && (i_hold_port == PORT_W'(port));
        remove = i_start_valid && i_start_listed && (i_start_port == PORT_W'(port));
        if (held_pop && arb_grant[port]) begin
          held_busy_r[port] <= 1'b1;
        end
        if ((i_hold_valid && i_hold_listed && (i_hold_port == PORT_W'(port))) || remove) begin
          held_busy_r[port] <= 1'b0;
        end
        if (append) begin
          held_wr_r[port] <= held_wr_r[port] + 1'b1;
        end
        if (remove) begin
          held_rd_r[port] <= held_rd_r[port] + 1'b1;
        end
        if (append && !remove) begin
          held_count_r[port] <= held_count_r[port] + 1'b1;
          held_any_r[port]   <= 1'b1;
        end else if (remove && !append) begin
          held_count_r[port] <= held_count_r[port] - 1'b1;
          held_any_r[port]   <= (held_count_r[port] != HELD_CNT_W'(1'b1));
        end
      end
    end
  end

  assign o_held = held_any_r;

  // ---------------------------------------------------------------------------
  // Packet FIFO
  // ---------------------------------------------------------------------------

  logic             pkt_push_ready;
  logic [PKT_W-1:0] pkt_out;

  pk_fifo_ram #(
    .WIDTH       (PKT_W),
    .DEPTH       (PKT_DEPTH),
    .FORCE_MACROS(1'b1)
  ) u_pkt_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(stage_valid_r[5]),
    .o_ready(pkt_push_ready),
    .i_data ({
      stage_r[5].head,
      desc_rd_data,
      stage_r[5].sub[SUB_W-1-:PORT_W],
      stage_r[5].tc,
      stage_r[5].held
    }),
    .o_valid(o_pkt_valid),
    .i_ready(i_pkt_ready),
    .o_data (pkt_out),
    .o_count(pkt_count)
  );

  assign {o_pkt_head, o_pkt_length, o_pkt_src, o_pkt_second, o_pkt_port, o_pkt_tc, o_pkt_listed} =
      pkt_out;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Exact count of every queue, for checks only
  logic [QUEUES-1:0][CNT_W-1:0] check_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_count_r <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        check_count_r[q] <= check_count_r[q] + CNT_W'(enq_hit[q]) - CNT_W'(deq_hit[q]);
      end
    end
  end

  function automatic logic [CNT_W-1:0] true_count(logic [QID_W-1:0] qid);
    return check_count_r[qid];
  endfunction

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> nonempty[deq_qid])
  else $error("pk_egr_tx_queue: pop of an empty queue");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq_valid |-> (true_count(enq_qid) < CNT_W'(PAGES)))
  else $error("pk_egr_tx_queue: more packets queued than pages");

  a_pkt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r[5] |-> pkt_push_ready)
  else $error("pk_egr_tx_queue: packet FIFO overflow");

  a_sub_list_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stage_valid_r[3] && stage_valid_r[4] && !stage_r[3].held && !stage_r[4].held &&
     (stage_r[3].sub[SUB_W-1:1] == stage_r[4].sub[SUB_W-1:1])) |-> (s3_par != stage_r[4].sub[0]))
  else $error("pk_egr_tx_queue: sub-list popped in two successive cycles");

  a_one_head_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_pop_wr && head_enq_wr) |-> (head_pop_addr != e1_sub_r))
  else $error("pk_egr_tx_queue: head written by pop and enqueue in one cycle");

  a_held_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_wr |-> (held_count_r[i_hold_port] < HELD_CNT_W'(HELD_DEPTH)))
  else $error("pk_egr_tx_queue: held list overflow");

  a_held_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_start_valid && i_start_listed) |-> (held_any_r[i_start_port] && held_busy_r[i_start_port]))
  else $error("pk_egr_tx_queue: held packet started that the list does not hold");

  a_flags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (nonempty[deq_qid] == (true_count(deq_qid) != '0)) &&
    (le1[deq_qid] == (true_count(deq_qid) <= CNT_W'(1'b1))) &&
    (le2[deq_qid] == (true_count(deq_qid) <= CNT_W'(2'd2))))
  else $error("pk_egr_tx_queue: queue flags out of step with the count");

  logic levels_match;

  always_comb begin
    levels_match = 1'b1;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      if (at_top[q] ? (check_count_r[q] < CNT_W'(2'd3)) :
                      (CNT_W'(level_r[q]) != check_count_r[q])) begin
        levels_match = 1'b0;
      end
    end
  end

  a_no_queue_work_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_busy_r |-> (!i_enq_valid && !tot_enq_d_valid_r && !pop_s3))
  else $error("pk_egr_tx_queue: queue work during the totals clear");

  a_levels_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) levels_match)
  else $error("pk_egr_tx_queue: queue level out of step with the count");

  a_exact_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fix_s4_r |-> ((diff_r + CNT_W'(s3_enq) - CNT_W'(s3_deq)) == check_count_r[fix_s4_qid_r]))
  else $error("pk_egr_tx_queue: exact count of a popped queue is wrong");

  a_flags_match_enq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (nonempty[enq_qid] == (true_count(enq_qid) != '0)) &&
    (le1[enq_qid] == (true_count(enq_qid) <= CNT_W'(1'b1))) &&
    (le2[enq_qid] == (true_count(enq_qid) <= CNT_W'(2'd2))))
  else $error("pk_egr_tx_queue: queue flags out of step with the count");
`endif

endmodule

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
  output logic [      TC_W-1:0] o_pkt_tc
);

  localparam int unsigned QUEUES = EGR_PORTS * CLASSES;
  localparam int unsigned CNT_W = PG_W + 1;
  localparam int unsigned PKT_DEPTH = 6;
  localparam int unsigned PKT_W = PG_W + PKT_DESC_W + QID_W;
  localparam int unsigned PKT_CNT_W = $clog2(PKT_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------

  // Each queue is two sub-lists that take packets in turn, so a sub-list is
  // popped at most every other cycle and its next pointer read has time to
  // return. The count decides emptiness for both sub-lists. The arrays are
  // packed, which keeps them in flops.
  logic [   QUEUES-1:0][CNT_W-1:0] count_r;
  logic [   QUEUES-1:0] nonempty_r;
  logic [   QUEUES-1:0] le1_r;
  logic [   QUEUES-1:0] le2_r;
  logic [   QUEUES-1:0] enq_par_r;
  logic [   QUEUES-1:0] deq_par_r;
  logic [   QUEUES-1:0][1:0][PG_W-1:0] head_r;
  logic [   QUEUES-1:0][1:0][PG_W-1:0] tail_r;
  logic [EGR_PORTS-1:0] xoff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r <= '0;
    end else begin
      xoff_r <= i_xoff;
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  logic [EGR_PORTS-1:0]              port_req;
  logic [EGR_PORTS-1:0][CLASSES-1:0] top_onehot;
  logic [EGR_PORTS-1:0][   TC_W-1:0] top_tc;
  logic                              arb_valid;
  logic [EGR_PORTS-1:0]              arb_grant;
  logic [   PORT_W-1:0]              arb_index;
  logic                              pop;
  logic [    QID_W-1:0]              deq_qid;
  logic [   QUEUES-1:0]              deq_hit;
  logic [   QUEUES-1:0]              enq_hit;
  logic [PKT_CNT_W-1:0]              pkt_count;
  logic                              s1_valid_r;
  logic                              s2_valid_r;
  logic                              s3_valid_r;
  logic [PKT_CNT_W-1:0]              pkt_reserved;

  // Ports with packets and top class per port
  always_comb begin
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      port_req[port]   = (|nonempty_r[port*CLASSES+:CLASSES]) && !xoff_r[port];
      top_onehot[port] = '0;
      top_tc[port]     = '0;
      for (int unsigned tc = 0; tc < CLASSES; tc++) begin
        if (nonempty_r[port*CLASSES+tc]) begin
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
  assign pkt_reserved = pkt_count + PKT_CNT_W'(s1_valid_r) + PKT_CNT_W'(s2_valid_r) +
                        PKT_CNT_W'(s3_valid_r);
  assign pop = arb_valid && (pkt_reserved < PKT_CNT_W'(PKT_DEPTH));
  assign deq_qid = {arb_index, top_tc[arb_index]};

  always_comb begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      deq_hit[q] = pop && arb_grant[q/CLASSES] && top_onehot[q/CLASSES][q%CLASSES];
      enq_hit[q] = i_enq_valid && (i_enq_qid == QID_W'(q));
    end
  end

  // ---------------------------------------------------------------------------
  // Counts and sub-list parities
  // ---------------------------------------------------------------------------

  // Both outcomes of a late pop decision are prepared per queue, so the
  // selection only drives the final multiplexer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
      le1_r      <= '1;
      le2_r      <= '1;
      enq_par_r  <= '0;
      deq_par_r  <= '0;
      count_r    <= '0;
    end else begin
      for (int unsigned q = 0; q < QUEUES; q++) begin
        logic [CNT_W-1:0] plus;
        logic [CNT_W-1:0] minus;
        plus  = count_r[q] + CNT_W'(enq_hit[q]);
        minus = plus - 1'b1;
        if (deq_hit[q]) begin
          count_r[q]    <= minus;
          nonempty_r[q] <= (minus != '0);
          le1_r[q]      <= (minus <= CNT_W'(1'b1));
          le2_r[q]      <= (minus <= CNT_W'(2'd2));
        end else begin
          count_r[q]    <= plus;
          nonempty_r[q] <= (plus != '0);
          le1_r[q]      <= (plus <= CNT_W'(1'b1));
          le2_r[q]      <= (plus <= CNT_W'(2'd2));
        end
      end
      enq_par_r <= enq_par_r ^ enq_hit;
      deq_par_r <= deq_par_r ^ deq_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer stage
  // ---------------------------------------------------------------------------

  logic             s1_enq_valid_r;
  logic [QID_W-1:0] s1_enq_qid_r;
  logic [ PG_W-1:0] s1_enq_page_r;
  logic [QID_W-1:0] s1_deq_qid_r;
  logic             s1_same_r;
  logic             s1_deq_sub_r;
  logic             s1_enq_sub_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r     <= 1'b0;
      s1_enq_valid_r <= 1'b0;
    end else begin
      s1_valid_r     <= pop;
      s1_enq_valid_r <= i_enq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_enq_qid_r  <= i_enq_qid;
    s1_enq_page_r <= i_enq_page;
    s1_deq_qid_r  <= deq_qid;
    s1_same_r     <= i_enq_valid && pop && (i_enq_qid == deq_qid);
    s1_deq_sub_r  <= |(deq_hit & deq_par_r);
    s1_enq_sub_r  <= |(enq_hit & enq_par_r);
  end

  // The flags now include this stage's own enqueue and pop. The sub-list of
  // each is its parity before the flip, taken in the selection cycle.
  logic             deq_sub;
  logic             enq_sub;
  logic             deq_last;
  logic             enq_to_empty;
  logic             pend1_valid_r;
  logic [QID_W-1:0] pend1_qid_r;
  logic             pend1_sub_r;
  logic             pend2_valid_r;
  logic [QID_W-1:0] pend2_qid_r;
  logic             pend2_sub_r;
  logic             pend_hit;
  logic [ PG_W-1:0] cur_head;
  logic             next_rd_en;
  logic [ PG_W-1:0] next_rd_data;
  logic             next_wr_en;

  assign deq_sub      = s1_deq_sub_r;
  assign enq_sub      = s1_enq_sub_r;
  assign deq_last     = s1_same_r ? le2_r[s1_deq_qid_r] : le1_r[s1_deq_qid_r];
  assign enq_to_empty = le2_r[s1_enq_qid_r];

  assign pend_hit     = pend2_valid_r && (pend2_qid_r == s1_deq_qid_r) && (pend2_sub_r == deq_sub);
  assign cur_head     = pend_hit ? next_rd_data : head_r[s1_deq_qid_r][deq_sub];

  assign next_rd_en   = s1_valid_r && !deq_last;
  assign next_wr_en   = s1_enq_valid_r && !enq_to_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend1_valid_r <= 1'b0;
      pend2_valid_r <= 1'b0;
    end else begin
      pend1_valid_r <= next_rd_en;
      pend2_valid_r <= pend1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pend1_qid_r <= s1_deq_qid_r;
    pend1_sub_r <= deq_sub;
    pend2_qid_r <= pend1_qid_r;
    pend2_sub_r <= pend1_sub_r;
  end

  // Heads and tails. A returning next pointer becomes the head, unless an
  // enqueue into the emptied sub-list writes it in the same cycle.
  always_ff @(posedge i_clk) begin
    if (pend2_valid_r) begin
      head_r[pend2_qid_r][pend2_sub_r] <= next_rd_data;
    end
    if (s1_enq_valid_r) begin
      tail_r[s1_enq_qid_r][enq_sub] <= s1_enq_page_r;
      if (enq_to_empty) begin
        head_r[s1_enq_qid_r][enq_sub] <= s1_enq_page_r;
      end
    end
  end

  pk_ram_1r1w #(
    .WIDTH(PG_W),
    .DEPTH(PAGES)
  ) u_pkt_next_ram (
    .i_clk    (i_clk),
    .i_wr_en  (next_wr_en),
    .i_wr_addr(tail_r[s1_enq_qid_r][enq_sub]),
    .i_wr_data(s1_enq_page_r),
    .i_rd_en  (next_rd_en),
    .i_rd_addr(cur_head),
    .o_rd_data(next_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Descriptor read
  // ---------------------------------------------------------------------------

  logic [QID_W-1:0] s2_qid_r;
  logic [PG_W-1:0] s2_page_r;
  logic [QID_W-1:0] s3_qid_r;
  logic [PG_W-1:0] s3_page_r;
  logic [PKT_DESC_W-1:0] desc_rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_qid_r  <= s1_deq_qid_r;
    s2_page_r <= cur_head;
    s3_qid_r  <= s2_qid_r;
    s3_page_r <= s2_page_r;
  end

  pk_ram_1r1w #(
    .WIDTH(PKT_DESC_W),
    .DEPTH(PAGES)
  ) u_desc_ram (
    .i_clk    (i_clk),
    .i_wr_en  (i_desc_wr_valid),
    .i_wr_addr(i_desc_wr_page),
    .i_wr_data(i_desc_wr_data),
    .i_rd_en  (s1_valid_r),
    .i_rd_addr(cur_head),
    .o_rd_data(desc_rd_data)
  );

  logic             pkt_push_ready;
  logic [PKT_W-1:0] pkt_out;

  pk_fifo #(
    .WIDTH(PKT_W),
    .DEPTH(PKT_DEPTH)
  ) u_pkt_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(s3_valid_r),
    .o_ready(pkt_push_ready),
    .i_data ({s3_page_r, desc_rd_data, s3_qid_r}),
    .o_valid(o_pkt_valid),
    .i_ready(i_pkt_ready),
    .o_data (pkt_out),
    .o_count(pkt_count)
  );

  assign {o_pkt_head, o_pkt_length, o_pkt_src, o_pkt_second, o_pkt_port, o_pkt_tc} = pkt_out;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> nonempty_r[deq_qid])
  else $error("pk_egr_tx_queue: pop of an empty queue");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enq_valid |-> (count_r[i_enq_qid] < CNT_W'(PAGES)))
  else $error("pk_egr_tx_queue: more packets queued than pages");

  a_pkt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> pkt_push_ready)
  else $error("pk_egr_tx_queue: packet FIFO overflow");

  a_pending_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_valid_r && pend1_valid_r) |-> !((pend1_qid_r == s1_deq_qid_r) && (pend1_sub_r == deq_sub)))
  else $error("pk_egr_tx_queue: sub-list popped again before its head returned");

  a_flags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nonempty_r[s1_deq_qid_r] == (count_r[s1_deq_qid_r] != '0))
  else $error("pk_egr_tx_queue: queue flags out of step with the count");
`endif

endmodule

// =============================================================================
// pk_regs_stats.sv : statistics counters and their read port
// =============================================================================

module pk_regs_stats
  import pk_pkg::*;
  import pk_regs_pkg::*;
#(
  parameter  build_t      BUILD = BUILD_DEFAULT,
  localparam int unsigned LINKS = BUILD.links
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  // Access, held from the request until its answer
  input  reg_addr_t        i_addr,
  output logic             o_hit,
  input  logic             i_read,
  output logic [31:0]      o_rdata,

  // Events from the units
  input  ing_rx_stats_t    i_ing_rx_stats,
  input  buf_stats_t       i_buf_stats,
  input  voq_stats_t       i_voq_stats,
  input  ing_sched_stats_t i_ing_sched_stats,
  input  seg_stats_t       i_seg_stats,
  input  ftx_stats_t       i_ftx_stats,
  input  frx_stats_t       i_frx_stats,
  input  reo_stats_t       i_reo_stats,
  input  egr_sched_stats_t i_egr_sched_stats,
  input  ctl_stats_t       i_ctl_stats,
  input  egr_tx_stats_t    i_egr_tx_stats,

  // Interrupt causes seen in the counted events
  output logic [IRQ_W-1:0] o_irq_events
);

  // ---------------------------------------------------------------------------
  // Counter map
  // ---------------------------------------------------------------------------

  function automatic logic is_word(int unsigned word_index, reg_addr_t addr, int unsigned count);
    return (word_index >= cnt_word(addr)) && (word_index < cnt_word(addr) + count);
  endfunction

  // Every per-link word of the map is readable in every build. Links that
  // the build does not have read zero.
  function automatic logic [CNT_WORDS-1:0] mapped_words();
    logic [CNT_WORDS-1:0] mapped;
    for (int unsigned word_index = 0; word_index < CNT_WORDS; word_index++) begin
      mapped[word_index] = is_word(word_index, CNT_ING_PKT_ACCEPTED, 6)
                   || is_word(word_index, CNT_BUF_PKT_DEQUEUED, 2)
                   || is_word(word_index, CNT_VOQ_CREDIT_IN, 4)
                   || is_word(word_index, CNT_SCHED_BURST, 2)
                   || is_word(word_index, CNT_SEG_CELL_SENT, 2)
                   || is_word(word_index, CNT_FTX_NO_ROUTE, 1)
                   || is_word(word_index, CNT_REO_DROP_WINDOW, 4)
                   || is_word(word_index, CNT_REO_LOSS_DROP, CLASSES)
                   || is_word(word_index, CNT_SCHED_CREDIT_ISSUED, 4)
                   || is_word(word_index, CNT_CTL_CELL_SENT, 8)
                   || is_word(word_index, CNT_EGR_PKT_SENT, 3)
                   || is_word(word_index, CNT_REO_DROP_RESET, 2)
                   || is_word(word_index, CNT_FTX_CELL_SENT, MAX_LINKS)
                   || is_word(word_index, CNT_FTX_LINK_DOWN, MAX_LINKS)
                   || is_word(word_index, CNT_FRX_CELL_RECEIVED, MAX_LINKS)
                   || is_word(word_index, CNT_FRX_CRC_ERROR, MAX_LINKS)
                   || is_word(word_index, CNT_FRX_MALFORMED, MAX_LINKS)
                   || is_word(word_index, CNT_FRX_LOST_CELL, MAX_LINKS);
    end
    return mapped;
  endfunction

  localparam logic [CNT_WORDS-1:0] MAPPED = mapped_words();

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------

  // Every field is a single-cycle pulse, so each counter sees at most one
  // event per cycle and events on different counters never collide. The
  // settled-bytes and discarded-packet counters add an amount.
  logic [CNT_WORDS-1:0] events;
  logic [CNT_WORDS-1:0] events_r;
  logic [31:0]          settled_bytes_r;
  logic [31:0]          seg_discarded_r;

  always_comb begin
    events = '0;

    events[cnt_word(CNT_ING_PKT_ACCEPTED)]      = i_ing_rx_stats.pkt_accepted;
    events[cnt_word(CNT_ING_DROP_UNMAPPED)]     = i_ing_rx_stats.drop_unmapped;
    events[cnt_word(CNT_ING_DROP_ADMISSION)]    = i_ing_rx_stats.drop_admission;
    events[cnt_word(CNT_ING_DROP_NO_DESC)]      = i_ing_rx_stats.drop_no_desc;
    events[cnt_word(CNT_ING_DROP_OVERSIZE)]     = i_ing_rx_stats.drop_oversize;
    events[cnt_word(CNT_ING_DROP_MC_EMPTY)]     = i_ing_rx_stats.drop_mc_empty;
    events[cnt_word(CNT_BUF_PKT_DEQUEUED)]      = i_buf_stats.pkt_dequeued;
    events[cnt_word(CNT_BUF_PKT_FLUSHED)]       = i_buf_stats.pkt_flushed;
    events[cnt_word(CNT_VOQ_CREDIT_IN)]         = i_voq_stats.credit_in;
    events[cnt_word(CNT_VOQ_CREDIT_RETURNED)]   = i_voq_stats.credit_returned;
    events[cnt_word(CNT_VOQ_STATUS_ON)]         = i_voq_stats.status_on_sent;
    events[cnt_word(CNT_VOQ_STATUS_OFF)]        = i_voq_stats.status_off_sent;
    events[cnt_word(CNT_SCHED_BURST)]           = i_ing_sched_stats.burst_started;
    events[cnt_word(CNT_SCHED_PARKED)]          = i_ing_sched_stats.dest_parked;
    events[cnt_word(CNT_SEG_CELL_SENT)]         = i_seg_stats.cell_sent;
    events[cnt_word(CNT_SEG_PKT_DISCARDED)]     = i_seg_stats.pkt_discarded != '0;
    events[cnt_word(CNT_FTX_NO_ROUTE)]          = i_ftx_stats.no_route_discard;
    events[cnt_word(CNT_REO_DROP_WINDOW)]       = i_reo_stats.drop_window;
    events[cnt_word(CNT_REO_DROP_EPOCH)]        = i_reo_stats.drop_epoch;
    events[cnt_word(CNT_REO_DROP_UNSYNCED)]     = i_reo_stats.drop_unsynced;
    events[cnt_word(CNT_REO_PKT_RELEASED)]      = i_reo_stats.pkt_released;
    events[cnt_word(CNT_REO_DROP_RESET)]        = i_reo_stats.reset_drop;
    events[cnt_word(CNT_SCHED_CREDIT_ISSUED)]   = i_egr_sched_stats.credit_issued;
    events[cnt_word(CNT_SCHED_CREDIT_RETURNED)] = i_egr_sched_stats.credit_returned;
    events[cnt_word(CNT_SCHED_CREDIT_SETTLED)]  = i_egr_sched_stats.credit_settled;
    events[cnt_word(CNT_SCHED_SETTLE_DROPPED)]  = i_egr_sched_stats.settle_dropped;
    events[cnt_word(CNT_SCHED_SETTLED_BYTES)]   = i_egr_sched_stats.settled_bytes != '0;
    events[cnt_word(CNT_CTL_CELL_SENT)]         = i_ctl_stats.ctrl_cell_sent;
    events[cnt_word(CNT_CTL_CELL_RECEIVED)]     = i_ctl_stats.ctrl_cell_received;
    events[cnt_word(CNT_CTL_SETUP_REFUSED)]     = i_ctl_stats.setup_refused;
    events[cnt_word(CNT_CTL_SETUP_TIMEOUT)]     = i_ctl_stats.setup_timeout;
    events[cnt_word(CNT_CTL_SYNC_DONE)]         = i_ctl_stats.sync_done;
    events[cnt_word(CNT_CTL_PROTOCOL_ERROR)]    = i_ctl_stats.protocol_error;
    events[cnt_word(CNT_CTL_NO_ROUTE)]          = i_ctl_stats.no_route_drop;
    events[cnt_word(CNT_CTL_PEER_LOST)]         = i_ctl_stats.peer_lost;
    events[cnt_word(CNT_EGR_PKT_SENT)]          = i_egr_tx_stats.pkt_sent;
    events[cnt_word(CNT_EGR_DROP_OVERFLOW)]     = i_egr_tx_stats.drop_overflow;
    events[cnt_word(CNT_EGR_PKT_ABORTED)]       = i_egr_tx_stats.pkt_aborted;

    for (int unsigned c = 0; c < CLASSES; c++) begin
      events[cnt_word(CNT_REO_LOSS_DROP)+c] = i_reo_stats.loss_drop[c];
    end

    for (int unsigned l = 0; l < LINKS; l++) begin
      events[cnt_word(CNT_FTX_CELL_SENT)+l]     = i_ftx_stats.cell_sent[l];
      events[cnt_word(CNT_FTX_LINK_DOWN)+l]     = i_ftx_stats.link_down_discard[l];
      events[cnt_word(CNT_FRX_CELL_RECEIVED)+l] = i_frx_stats.cell_received[l];
      events[cnt_word(CNT_FRX_CRC_ERROR)+l]     = i_frx_stats.crc_error[l];
      events[cnt_word(CNT_FRX_MALFORMED)+l]     = i_frx_stats.malformed[l];
      events[cnt_word(CNT_FRX_LOST_CELL)+l]     = i_frx_stats.lost_cell[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r        <= '0;
      settled_bytes_r <= '0;
      seg_discarded_r <= '0;
    end else begin
      events_r        <= events;
      settled_bytes_r <= 32'(i_egr_sched_stats.settled_bytes);
      seg_discarded_r <= 32'(i_seg_stats.pkt_discarded);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // A word with no event source never leaves zero, so synthesis keeps no
  // flops for it
  logic [CNT_WORDS-1:0][31:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int unsigned w = 0; w < CNT_WORDS; w++) begin
        if (w == cnt_word(CNT_SCHED_SETTLED_BYTES)) begin
          count_r[w] <= count_r[w] + settled_bytes_r;
        end else if (w == cnt_word(CNT_SEG_PKT_DISCARDED)) begin
          count_r[w] <= count_r[w] + seg_discarded_r;
        end else if (events_r[w]) begin
          count_r[w] <= count_r[w] + 32'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  logic [CNT_INDEX_W-1:0] addr_word;
  logic                   in_region;

  assign addr_word = i_addr[REG_SHIFT+:CNT_INDEX_W];
  assign in_region = (i_addr[APB_ADDR_W-1:REG_SHIFT+CNT_INDEX_W] == CNT_BASE[APB_ADDR_W-1:REG_SHIFT+CNT_INDEX_W])
                     && (i_addr[REG_SHIFT-1:0] == '0);
  assign o_hit     = in_region && (32'(addr_word) < CNT_WORDS) && MAPPED[addr_word[$clog2(CNT_WORDS)-1:0]];

  always_ff @(posedge i_clk) begin
    if (i_read && o_hit) begin
      o_rdata <= count_r[addr_word[$clog2(CNT_WORDS)-1:0]];
    end else begin
      o_rdata <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------------

  always_comb begin
    o_irq_events                   = '0;
    o_irq_events[IRQ_SETUP_FAIL]   = events_r[cnt_word(CNT_CTL_SETUP_REFUSED)] || events_r[cnt_word(CNT_CTL_SETUP_TIMEOUT)];
    o_irq_events[IRQ_CRC_ERROR]    = |events_r[cnt_word(CNT_FRX_CRC_ERROR)+:MAX_LINKS];
    o_irq_events[IRQ_LOSS_DROP]    = |events_r[cnt_word(CNT_REO_LOSS_DROP)+:CLASSES];
    o_irq_events[IRQ_EGR_OVERFLOW] = events_r[cnt_word(CNT_EGR_DROP_OVERFLOW)];
  end

  // verilator lint_off UNUSEDSIGNAL
  // Per-link events of links the build does not have
  logic unused;
  assign unused = ^{
    i_ftx_stats.cell_sent,
    i_ftx_stats.link_down_discard,
    i_frx_stats.cell_received,
    i_frx_stats.crc_error,
    i_frx_stats.malformed,
    i_frx_stats.lost_cell
  };
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_events_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (events_r & ~MAPPED) == '0)
  else $error("pk_regs_stats: event on a word outside the counter map");

  a_read_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit |-> in_region)
  else $error("pk_regs_stats: hit outside the counter region");
`endif

endmodule

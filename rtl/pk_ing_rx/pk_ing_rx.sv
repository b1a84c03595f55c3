// =============================================================================
// pk_ing_rx.sv : host stream receive, mapping and admission
// =============================================================================

module pk_ing_rx
  import pk_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input regs_cfg_t i_cfg,

  // Tables
  input  logic     i_tbl_valid,
  input  tbl_req_t i_tbl_req,
  output tbl_rsp_t o_tbl_rsp,

  // Host stream
  input  logic                   i_tvalid,
  output logic                   o_tready,
  input  logic [     BEAT_W-1:0] i_tdata,
  input  logic [ BEAT_BYTES-1:0] i_tkeep,
  input  logic                   i_tlast,
  input  logic [ING_TUSER_W-1:0] i_tuser,

  // Buffer writes
  output logic                    o_buf_wr_valid,
  input  logic                    i_buf_wr_ready,
  output buf_wr_t                 o_buf_wr,
  input  logic                    i_buf_wr_done_valid,
  input  buf_wr_done_t            i_buf_wr_done,
  input  logic         [PAGE_W:0] i_free_pages,
  input  logic         [DESC_W:0] i_free_descs,
  input  logic                    i_page_rel_valid,
  input  page_rel_t               i_page_rel,

  // Enqueue requests
  output logic     o_enq_valid,
  input  logic     i_enq_ready,
  output enq_req_t o_enq,

  // Reservations
  input  logic     i_rsv_valid,
  input  rsv_req_t i_rsv,
  output logic     o_rsv_rsp_valid,
  output rsv_rsp_t o_rsv_rsp,

  output ing_rx_stats_t o_stats
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned SYSPORTS = BUILD.devices * EGR_PORTS;
  localparam int unsigned GROUPS = BUILD.mc_groups;
  localparam int unsigned SLOTS = BUILD.rsv_flows;
  localparam int unsigned VOQ_AW = $clog2(VOQS);
  localparam int unsigned DEVICES = BUILD.devices;
  localparam int unsigned DEV_AW = $clog2(DEVICES);
  localparam int unsigned PORT_AW = $clog2(BUILD.voq_ports);
  localparam int unsigned MEMBERS = BUILD.mc_members;

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // The clear lasts as long as pk_voq's, which holds the member table, so
  // that both units release a held table request in the same cycle
  localparam int unsigned INIT_DEPTH = max2(max2(VOQS, MEMBERS), max2(SYSPORTS, GROUPS));
  localparam int unsigned INIT_AW = $clog2(INIT_DEPTH);

  // A beat waits in the beat RAM from its acceptance until its decision
  // is read, seven cycles, and its slot is seen free one cycle later
  localparam int unsigned DATA_DEPTH = 8;

  // Packets between acceptance and enqueue, enough for the lookup pipeline
  // and pk_buf's answer at one packet per cycle
  localparam int unsigned REC_DEPTH = 32;
  localparam int unsigned OUT_W = $clog2(REC_DEPTH + 1);

  typedef struct packed {
    logic send;
    logic sop;
    logic eop;
    logic abort_pkt;
    logic page;
  } dec_t;

  typedef struct packed {
    enq_req_t             enq;
    logic [MC_REFS_W-1:0] need;
    logic                 aborted;
  } rec_t;

  typedef struct packed {
    enq_req_t             enq;
    logic [MC_REFS_W-1:0] need;
  } enq_entry_t;

  // ---------------------------------------------------------------------------
  // Table clear after reset
  // ---------------------------------------------------------------------------

  logic               init_r;
  logic               init_nxt;
  logic [INIT_AW-1:0] init_addr_r;

  assign init_nxt = init_r && (init_addr_r != INIT_AW'(INIT_DEPTH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      init_r      <= init_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Table requests
  // ---------------------------------------------------------------------------

  // A request is held until the clear has ended. A mapping read waits for a
  // cycle with no beat entering the lookup, which the input makes by dropping
  // tready for one cycle.
  logic            hold_valid_r;
  logic            hold_valid_nxt;
  tbl_req_t        hold_r;
  tbl_req_t        hold_nxt;
  logic            hold_take;
  logic            hold_map_rd_nxt;
  logic            hold_map;
  logic            hold_min;
  logic            hold_group;
  logic            hold_map_rd;
  logic            issue;
  logic            map_wr;
  logic            map_rd;
  logic            group_wr;
  logic            min_valid;
  logic            map_wr_rsp_r;
  logic            map_rd_valid;
  logic     [31:0] map_rd_data;
  tbl_rsp_t        min_rsp;
  logic            beat_taken_r;

  assign hold_map    = (hold_r.table_id == TBL_MAP);
  assign hold_min    = (hold_r.table_id == TBL_VOQ_MIN);
  assign hold_group  = (hold_r.table_id == TBL_MC_GROUP);
  assign hold_map_rd = hold_valid_r && hold_map && !hold_r.write;
  assign issue       = hold_valid_r && !init_r && !(hold_map_rd && beat_taken_r);

  assign map_wr      = issue && hold_map && hold_r.write;
  assign map_rd      = issue && hold_map && !hold_r.write;
  assign group_wr    = issue && hold_group && hold_r.write;
  assign min_valid   = issue && hold_min;

  // The next request is known here so that the input can drop its
  // registered ready in the cycle the mapping read waits for
  assign hold_take       = i_tbl_valid && (i_tbl_req.table_id inside {TBL_MAP, TBL_VOQ_MIN, TBL_MC_GROUP});
  assign hold_valid_nxt  = hold_take || (hold_valid_r && !issue);
  assign hold_nxt        = hold_take ? i_tbl_req : hold_r;
  assign hold_map_rd_nxt = hold_valid_nxt && (hold_nxt.table_id == TBL_MAP) && !hold_nxt.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      map_wr_rsp_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      map_wr_rsp_r <= map_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= hold_nxt;
  end

  // pk_voq answers the group table. The answers are merged into one
  // register, a cycle after the table gives them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp       <= min_rsp;
      o_tbl_rsp.valid <= min_rsp.valid || map_rd_valid || map_wr_rsp_r;
      if (map_rd_valid) begin
        o_tbl_rsp.rdata <= map_rd_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host stream input
  // ---------------------------------------------------------------------------

  logic                   in_packet_r;
  logic                   in_packet_nxt;
  logic       [OUT_W-1:0] outstanding_r;
  logic       [OUT_W-1:0] outstanding_nxt;
  logic                   room_nxt;
  logic                   tready_r;
  logic                   handshake;
  logic                   beat_sop;
  ing_tuser_t             tuser;

  // The ready is computed from the next state of every condition, so that
  // it leaves the unit from a flop
  assign tuser = ing_tuser_t'(i_tuser);
  assign o_tready = tready_r;
  assign handshake = i_tvalid && tready_r;
  assign beat_sop = !in_packet_r;
  assign in_packet_nxt = handshake ? !i_tlast : in_packet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r  <= 1'b0;
      beat_taken_r <= 1'b0;
      tready_r     <= 1'b0;
    end else begin
      beat_taken_r <= handshake;
      in_packet_r  <= in_packet_nxt;
      tready_r     <= !init_nxt && room_nxt && !hold_map_rd_nxt
                   && (in_packet_nxt || (outstanding_nxt < OUT_W'(REC_DEPTH)));
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, admission, releases and the shared pool
  // ---------------------------------------------------------------------------

  logic                                       dec_valid;
  dec_t                                       dec_in;
  logic                                       rec_valid;
  rec_t                                       rec_in;
  logic          [  MC_REFS_W-1:0]            max_group;
  logic          [    CLASSES-1:0][ PAGE_W:0] thr;
  logic          [       PAGE_W:0]            free_shared;
  logic          [       PAGE_W:0]            free_room;
  logic          [      DEVICES-1:0][ PAGE_W:0] dev_pages;
  logic          [      DEVICES-1:0]          draining;
  logic                                       dev_adm_valid;
  logic          [      DEVICES-1:0]          dev_adm_oh;
  logic                                       dev_adm_abort;
  logic                                       dev_start_valid;
  logic          [      PORT_AW-1:0]          dev_start_port;
  logic          [       DEV_AW-1:0]          dev_start_dev;
  logic signed   [     DESC_W+1:0]            desc_base;
  logic          [      SLOTS-1:0]            slot_valid;
  logic          [      SLOTS-1:0][VOQ_W-1:0] slot_voq;
  logic          [      SLOTS-1:0][ PAGE_W:0] slot_min;
  logic          [      SLOTS-1:0]            slot_changed;
  logic                                       copy_wr_en;
  logic          [     VOQ_AW-1:0]            copy_wr_addr;
  logic          [       PAGE_W:0]            copy_wr_data;
  logic                                       copy_next_en;
  logic          [     VOQ_AW-1:0]            copy_next_addr;
  logic                                       port_copy_wr_en;
  logic          [      PORT_AW-1:0]          port_copy_wr_addr;
  logic          [       PAGE_W:0]            port_copy_wr_data;
  logic          [    CLASSES-1:0]            mc_rel;
  logic          [     PAGE_W+2:0]            rel_step;
  logic          [     PAGE_W+2:0]            rel_step_up;
  logic          [     PAGE_W+2:0]            rel_step_down;
  logic          [    MC_REFS_W:0]            owed_dec_r;
  logic                                       page_inc;
  logic                                       page_dec;
  logic                                       adm_slot_upd;
  logic          [      SLOTS-1:0]            adm_slot_oh;
  logic signed   [            7:0]            adm_slot_delta;
  logic                                       rel_slot_upd;
  logic          [      SLOTS-1:0]            rel_slot_oh;
  logic                                       refused;
  ing_rx_stats_t                              drops;

  pk_ing_rx_adm #(
    .BUILD  (BUILD),
    .INIT_AW(INIT_AW)
  ) u_adm (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_init_valid  (init_r),
    .i_init_addr   (init_addr_r),
    .i_map_wr      (map_wr),
    .i_map_rd      (map_rd),
    .i_group_wr    (group_wr),
    .i_tbl_addr    (hold_r.addr),
    .i_tbl_wdata   (hold_r.wdata),
    .o_map_rd_valid(map_rd_valid),
    .o_map_rd_data (map_rd_data),
    .o_max_group   (max_group),
    .i_beat_valid  (handshake),
    .i_beat_sop    (beat_sop),
    .i_beat_last   (i_tlast),
    .i_beat_user   (tuser),
    .i_beat_keep   (i_tkeep),
    .i_thr         (thr),
    .i_desc_base   (desc_base),
    .i_slot_valid  (slot_valid),
    .i_slot_voq    (slot_voq),
    .i_slot_min    (slot_min),
    .i_slot_changed(slot_changed),
    .i_free_shared (free_shared),
    .i_free_room   (free_room),
    .i_dev_pages   (dev_pages),
    .i_draining    (draining),
    .i_copy_wr_en    (copy_wr_en),
    .i_copy_wr_addr  (copy_wr_addr),
    .i_copy_wr_data  (copy_wr_data),
    .i_copy_next_en  (copy_next_en),
    .i_copy_next_addr(copy_next_addr),
    .i_mc_rel        (mc_rel),
    .i_rel_step      (rel_step[PAGE_W:0]),
    .i_rel_step_up   (rel_step_up[PAGE_W:0]),
    .i_rel_step_down (rel_step_down[PAGE_W:0]),
    .i_owed_dec    (owed_dec_r),
    .i_port_copy_wr_en  (port_copy_wr_en),
    .i_port_copy_wr_addr(port_copy_wr_addr),
    .i_port_copy_wr_data(port_copy_wr_data),
    .o_dec_valid   (dec_valid),
    .o_dec_send    (dec_in.send),
    .o_dec_sop     (dec_in.sop),
    .o_dec_eop     (dec_in.eop),
    .o_dec_abort   (dec_in.abort_pkt),
    .o_dec_page    (dec_in.page),
    .o_rec_valid   (rec_valid),
    .o_rec         (rec_in.enq),
    .o_rec_need    (rec_in.need),
    .o_rec_aborted (rec_in.aborted),
    .o_dev_adm_valid  (dev_adm_valid),
    .o_dev_adm_oh     (dev_adm_oh),
    .o_dev_adm_abort  (dev_adm_abort),
    .o_dev_start_valid(dev_start_valid),
    .o_dev_start_port (dev_start_port),
    .o_dev_start_dev  (dev_start_dev),
    .o_page_inc    (page_inc),
    .o_slot_upd    (adm_slot_upd),
    .o_slot_oh     (adm_slot_oh),
    .o_slot_delta  (adm_slot_delta),
    .o_refused     (refused),
    .o_drops       (drops)
  );

  pk_ing_rx_rel #(
    .BUILD  (BUILD),
    .INIT_AW(INIT_AW)
  ) u_rel (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_init_valid    (init_r),
    .i_init_addr     (init_addr_r),
    .i_page_rel_valid(i_page_rel_valid),
    .i_page_rel      (i_page_rel),
    .i_slot_valid    (slot_valid),
    .i_slot_voq      (slot_voq),
    .o_slot_upd      (rel_slot_upd),
    .o_slot_oh       (rel_slot_oh),
    .o_step          (rel_step),
    .o_step_up       (rel_step_up),
    .o_step_down     (rel_step_down),
    .o_copy_wr_en    (copy_wr_en),
    .o_copy_wr_addr  (copy_wr_addr),
    .o_copy_wr_data  (copy_wr_data),
    .o_copy_next_en  (copy_next_en),
    .o_copy_next_addr(copy_next_addr),
    .o_mc_rel        (mc_rel)
  );

  pk_ing_rx_dev #(
    .BUILD  (BUILD),
    .INIT_AW(INIT_AW)
  ) u_dev (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_init_valid    (init_r),
    .i_init_addr     (init_addr_r),
    .i_adm_valid     (dev_adm_valid),
    .i_adm_dev_oh    (dev_adm_oh),
    .i_adm_abort     (dev_adm_abort),
    .i_start_valid   (dev_start_valid),
    .i_start_port    (dev_start_port),
    .i_start_dev     (dev_start_dev),
    .i_page_rel_valid(i_page_rel_valid),
    .i_page_rel      (i_page_rel),
    .o_dev_pages     (dev_pages),
    .o_draining      (draining)
  );

  pk_ing_rx_port #(
    .BUILD  (BUILD),
    .INIT_AW(INIT_AW)
  ) u_port (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_init_valid    (init_r),
    .i_init_addr     (init_addr_r),
    .i_page_rel_valid(i_page_rel_valid),
    .i_page_rel      (i_page_rel),
    .o_copy_wr_en    (port_copy_wr_en),
    .o_copy_wr_addr  (port_copy_wr_addr),
    .o_copy_wr_data  (port_copy_wr_data)
  );

  pk_ing_rx_pool #(
    .BUILD(BUILD)
  ) u_pool (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_free_pages   (i_free_pages),
    .i_free_descs   (i_free_descs),
    .i_max_group    (max_group),
    .i_page_inc     (page_inc),
    .i_page_dec     (page_dec),
    .i_adm_valid    (adm_slot_upd),
    .i_adm_slot     (adm_slot_oh),
    .i_adm_delta    (adm_slot_delta),
    .i_rel_valid    (rel_slot_upd),
    .i_rel_slot     (rel_slot_oh),
    .i_rel_step     (rel_step),
    .i_rel_step_up  (rel_step_up),
    .i_rel_step_down(rel_step_down),
    .o_slot_valid   (slot_valid),
    .o_slot_voq     (slot_voq),
    .o_slot_min     (slot_min),
    .o_slot_changed (slot_changed),
    .o_thr          (thr),
    .o_free_shared  (free_shared),
    .o_free_room    (free_room),
    .o_desc_base    (desc_base),
    .i_rsv_valid    (i_rsv_valid),
    .i_rsv          (i_rsv),
    .o_rsv_rsp_valid(o_rsv_rsp_valid),
    .o_rsv_rsp      (o_rsv_rsp),
    .i_tbl_valid    (min_valid),
    .i_tbl_req      (hold_r),
    .o_tbl_rsp      (min_rsp)
  );

  // ---------------------------------------------------------------------------
  // Beats to pk_buf
  // ---------------------------------------------------------------------------

  // FIFO counts are not needed: the outstanding packet count bounds the
  // record and enqueue FIFOs
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(REC_DEPTH + 1)-1:0] rec_count;
  logic [$clog2(REC_DEPTH + 1)-1:0] enq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_ing_rx_beats #(
    .DEPTH(DATA_DEPTH)
  ) u_beats (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_beat_valid(handshake),
    .o_room_nxt  (room_nxt),
    .i_beat_data (i_tdata),
    .i_dec_valid (dec_valid),
    .i_dec_send  (dec_in.send),
    .i_dec_sop   (dec_in.sop),
    .i_dec_eop   (dec_in.eop),
    .i_dec_abort (dec_in.abort_pkt),
    .i_dec_page  (dec_in.page),
    .o_wr_valid  (o_buf_wr_valid),
    .i_wr_ready  (i_buf_wr_ready),
    .o_wr        (o_buf_wr),
    .o_page_taken(page_dec)
  );

  // ---------------------------------------------------------------------------
  // Packet records and enqueue requests
  // ---------------------------------------------------------------------------

  logic       rec_ready;
  logic       rec_head_valid;
  rec_t       rec_head;
  logic       enq_push;
  enq_entry_t enq_in;
  logic       enq_in_ready;
  logic       enq_head_valid;
  enq_entry_t enq_head;
  logic       enq_taken;
  logic       done_aborted;

  pk_fifo_ram #(
    .WIDTH       ($bits(rec_t)),
    .DEPTH       (REC_DEPTH),
    .FORCE_MACROS(1'b1)
  ) u_rec (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(rec_valid),
    .o_ready(rec_ready),
    .i_data (rec_in),
    .o_valid(rec_head_valid),
    .i_ready(i_buf_wr_done_valid),
    .o_data (rec_head),
    .o_count(rec_count)
  );

  always_comb begin
    enq_in                = '0;
    enq_in.enq            = rec_head.enq;
    enq_in.enq.first_page = i_buf_wr_done.first_page;
    enq_in.enq.pages      = i_buf_wr_done.pages;
    enq_in.need           = rec_head.need;
  end

  assign done_aborted = i_buf_wr_done_valid && rec_head.aborted;
  assign enq_push     = i_buf_wr_done_valid && !rec_head.aborted;

  pk_fifo_ram #(
    .WIDTH       ($bits(enq_entry_t)),
    .DEPTH       (REC_DEPTH),
    .FORCE_MACROS(1'b1),
    .OUTPUT_FLOPS(1'b1)
  ) u_enq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(enq_push),
    .o_ready(enq_in_ready),
    .i_data (enq_in),
    .o_valid(enq_head_valid),
    .i_ready(i_enq_ready),
    .o_data (enq_head),
    .o_count(enq_count)
  );

  assign o_enq_valid = enq_head_valid;
  assign o_enq       = enq_head.enq;
  assign enq_taken   = o_enq_valid && i_enq_ready;

  // Every packet started counts until it is refused, aborted or enqueued,
  // which bounds both FIFOs above
  assign outstanding_nxt = outstanding_r + OUT_W'(handshake && beat_sop)
                         - OUT_W'(refused) - OUT_W'(done_aborted) - OUT_W'(enq_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      owed_dec_r    <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
      owed_dec_r    <= (enq_taken ? (MC_REFS_W + 1)'(enq_head.need) : '0)
                     + (done_aborted ? (MC_REFS_W + 1)'(rec_head.need) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats              <= drops;
      o_stats.pkt_accepted <= enq_taken;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_tvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tvalid && !o_tready) |=> i_tvalid);

  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid |-> rec_ready);

  a_enq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_push |-> enq_in_ready);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_wr_done_valid |-> rec_head_valid);

  a_done_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_buf_wr_done_valid |-> (i_buf_wr_done.aborted == rec_head.aborted));

  a_buf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_buf_wr_valid && !i_buf_wr_ready) |=> (o_buf_wr_valid && $stable(
    o_buf_wr
  )));

  a_enq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_enq_valid && !i_enq_ready) |=> (o_enq_valid && $stable(
    o_enq
  )));

  a_one_table_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tbl_valid && (i_tbl_req.table_id inside {TBL_MAP, TBL_VOQ_MIN, TBL_MC_GROUP})) |-> !hold_valid_r);
`endif

endmodule

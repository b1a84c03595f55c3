// =============================================================================
// tb_pk_reo.sv : pk_reo unit testbench with a sender model
// =============================================================================

module tb_pk_reo
  import pk_pkg::*;
#(
  parameter profile_e PROFILE = PROFILE_REDUCED
);

  // ---------------------------------------------------------------------------
  // Build and constants
  // ---------------------------------------------------------------------------

  localparam build_t BUILD       = make_build(TOPO_FABRIC, PROFILE);
  localparam int     LINKS       = BUILD.links;
  localparam int     WIRES       = LINKS + 1;
  localparam int     LOOPBACK    = LINKS;
  localparam int     DEVICES     = BUILD.devices;
  localparam int     SLOTS       = BUILD.reo_slots;
  localparam int     OWN_DEV     = 0;
  localparam int     ID_MOD      = 1 << (PORT_W + SYSPORT_W);
  localparam int     SEQ_MOD     = 1 << SEQ_W;
  localparam int     IDLE_LIMIT  = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  regs_cfg_t                       cfg;
  logic                            cell_valid;
  logic                            cell_ready;
  rx_cell_t                        in_cell;
  logic                            beat_valid;
  logic                            beat_ready;
  egr_beat_t                       beat;
  logic [DEVICES-1:0][EPOCH_W-1:0] rx_epoch;
  logic [DEVICES-1:0]              peer_synced;
  logic                            peer_reset_valid;
  logic [DEV_W-1:0]                peer_reset_dev;
  logic                            peer_reset_restart;
  logic [SLOT_W:0]                 free_slots;
  reo_stats_t                      stats;

  always #1 clk = ~clk;

  pk_reo #(
    .BUILD (BUILD)
  ) dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_cfg              (cfg),
    .i_cell_valid       (cell_valid),
    .o_cell_ready       (cell_ready),
    .i_cell             (in_cell),
    .o_beat_valid       (beat_valid),
    .i_beat_ready       (beat_ready),
    .o_beat             (beat),
    .i_rx_epoch         (rx_epoch),
    .i_peer_synced      (peer_synced),
    .i_peer_reset_valid (peer_reset_valid),
    .i_peer_reset_dev   (peer_reset_dev),
    .i_peer_reset_restart (peer_reset_restart),
    .o_free_slots       (free_slots),
    .o_stats            (stats)
  );

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------

  longint unsigned rng_state = 64'h9E3779B97F4A7C15;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[40:9];
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Sender model
  // ---------------------------------------------------------------------------

  class packet_c;
    int          ctx;
    int          index;
    int          id;
    int          length;
    bit          optional;
    byte unsigned data[];
    bit          dropped;
    bit          may_open;
    bit          done;
    longint      start;
    longint      stop;
  endclass

  typedef struct {
    logic [CELL_W-1:0] data;
    int                words;
    int                lane;
    int                headers;
    longint            arrive;
  } wire_cell_t;

  class context_c;
    int           ctx;
    int           dev;
    int           tc;
    int           seq;
    int           epoch;
    int           pkt_index;
    int           next_id;
    longint       hold_until;
    byte unsigned stream[$];
    longint       base;
    longint       hdr_pos[$];
    int           hdr_index[$];
    packet_c      live[$];
    packet_c      pending[$];
    int           packets_left;
    int           min_len;
    int           max_len;
    int           burst_max;
    int           cells_sent;
    int           last_seq;
    int           wire_rr;
    wire_cell_t   ready_cells[$];
    bit           open;
    packet_c      open_pkt;
    int           open_off;
    longint       first_after_loss;
    longint       loss_stop;
  endclass

  context_c   ctxs[int];
  int         ctx_order[$];
  wire_cell_t wires[WIRES][$];
  longint     wire_last[WIRES];
  int         skew[WIRES];
  bit         wire_down[WIRES];
  longint     cycle;

  // Test knobs
  int         rate_permille;
  int         ready_percent;
  int         max_skew;
  int         lose_ctx;
  int         lose_seq;
  int         scatter_rate;
  int         fail_wire;
  longint     fail_time;
  int         fail_count;
  longint     fail_first;
  int         tail_ctx;
  longint     tail_from;
  longint     tail_to;

  // Counts
  int         errors;
  int         delivered;
  int         dropped_model [CLASSES];
  int         loss_counted  [CLASSES];
  int         window_counted;
  int         epoch_counted;
  int         unsynced_counted;
  int         released_counted;
  int         reset_counted;
  longint     loss_first    [CLASSES];
  longint     loss_last     [CLASSES];
  longint     taken_at      [int];
  int         window_expected;
  int         epoch_expected;
  int         unsynced_expected;

  // Packets of sessions that a kept flush ended: each one is delivered or
  // counted once as lost. A kept flush that a restart follows may count the
  // open packet of each class, up to the slack.
  packet_c    kept_old      [CLASSES][$];
  int         loss_slack    [CLASSES];
  longint     beats_out;
  longint     progress_in;
  longint     progress_out;

  function automatic void fail(string text);
    if (errors < 10) begin
      $display("  error at cycle %0d: %s", cycle, text);
    end
    errors++;
  endfunction

  function automatic context_c add_context(int dev, int tc, int packets, int min_len, int max_len,
                                           int burst_max);
    context_c c = new();
    c.ctx          = dev * CLASSES + tc;
    c.dev          = dev;
    c.tc           = tc;
    c.epoch        = int'(rx_epoch[dev]);
    c.packets_left = packets;
    c.min_len      = min_len;
    c.max_len      = max_len;
    c.burst_max    = burst_max;
    c.wire_rr      = rand_range(0, LINKS - 1);
    c.loss_stop    = -1;
    c.first_after_loss = -1;
    ctxs[c.ctx]    = c;
    ctx_order.push_back(c.ctx);
    return c;
  endfunction

  // Cell header and payload in the order pk_frx delivers them
  function automatic logic [CELL_W-1:0] make_cell(int dev, int tc, int seq, int epoch, int first_offset,
                                                  int pkt_index, byte unsigned payload[$],
                                                  output int words);
    logic [CELL_W-1:0] data;
    int                total;
    total = CELL_HDR_BYTES + payload.size() + CRC_BYTES;
    words = (total + WORD_BYTES - 1) / WORD_BYTES;
    if (words < CELL_MIN_WORDS) begin
      words = CELL_MIN_WORDS;
    end
    data          = '0;
    data[7:0]     = CELL_DATA;
    data[15:8]    = 8'(words);
    data[23:16]   = 8'(dev);
    data[31:24]   = 8'(OWN_DEV);
    data[39:32]   = 8'(tc);
    data[53:40]   = SEQ_W'(seq);
    data[55:54]   = EPOCH_W'(epoch);
    data[63:56]   = 8'(first_offset);
    data[79:64]   = 16'(pkt_index);
    data[95:88]   = 8'(payload.size());
    for (int index = 0; index < payload.size(); index++) begin
      data[8*(CELL_HDR_BYTES+index)+:8] = payload[index];
    end
    return data;
  endfunction

  // A packet is added to the context's byte stream
  function automatic void add_packet(context_c c, int length);
    packet_c p = new();
    int      id;
    p.ctx    = c.ctx;
    p.index  = c.pkt_index;
    p.id     = c.next_id;
    c.next_id = (c.next_id + 1) % ID_MOD;
    p.length = length;
    p.data   = new[p.length];
    p.start  = c.base + c.stream.size();
    p.stop   = p.start + PKT_HDR_BYTES + p.length;
    id       = p.id;
    c.hdr_pos.push_back(p.start);
    c.hdr_index.push_back(p.index);
    c.stream.push_back(8'(p.length));
    c.stream.push_back(8'(p.length >> 8));
    c.stream.push_back(8'(id % EGR_PORTS));
    c.stream.push_back(8'(id / EGR_PORTS));
    c.stream.push_back(8'((id / EGR_PORTS) >> 8));
    c.stream.push_back(8'h00);
    c.stream.push_back(8'h00);
    c.stream.push_back(8'h00);
    for (int b = 0; b < p.length; b++) begin
      p.data[b] = 8'(rnd());
      c.stream.push_back(p.data[b]);
    end
    c.live.push_back(p);
    c.pending.push_back(p);
    c.pkt_index = (c.pkt_index + 1) % (1 << PKT_INDEX_W);
  endfunction

  // A burst of packets is packed into full cells. The last cell of a burst
  // is closed short when no further burst follows at once.
  function automatic void make_burst(context_c c);
    int count;
    count = rand_range(1, c.burst_max);
    for (int n = 0; n < count && c.packets_left > 0; n++) begin
      add_packet(c, rand_range(c.min_len, c.max_len));
      c.packets_left--;
    end
    while (c.stream.size() >= CELL_MAX_PAYLOAD) begin
      cut_cell(c, CELL_MAX_PAYLOAD);
    end
    if ((c.stream.size() > 0) && ((c.packets_left == 0) || (rnd() % 4 != 0))) begin
      cut_cell(c, c.stream.size());
    end
  endfunction

  function automatic void cut_cell(context_c c, int bytes);
    byte unsigned payload[$];
    int           first_offset;
    int           pkt_index;
    int           words;
    wire_cell_t   wc;
    longint       low;
    longint       high;
    low          = c.base;
    high         = c.base + bytes;
    first_offset = NO_FIRST_HEADER;
    pkt_index    = c.pkt_index;
    wc.headers   = 0;
    while ((c.hdr_pos.size() > 0) && (c.hdr_pos[0] < high)) begin
      wc.headers++;
      if (first_offset == NO_FIRST_HEADER) begin
        first_offset = int'(c.hdr_pos[0] - low);
        pkt_index    = c.hdr_index[0];
      end
      void'(c.hdr_pos.pop_front());
      void'(c.hdr_index.pop_front());
    end
    for (int b = 0; b < bytes; b++) begin
      payload.push_back(c.stream.pop_front());
    end
    c.base = high;
    wc.data  = make_cell(c.dev, c.tc, c.seq, c.epoch, first_offset, pkt_index, payload, words);
    wc.words = words;
    wc.lane  = -1;
    c.ready_cells.push_back(wc);
    c.seq = (c.seq + 1) % SEQ_MOD;
  endfunction

  // Packets with any byte in a lost cell are lost. One that began before
  // the cell may already be open at egress.
  function automatic void mark_lost(context_c c, longint low, longint high);
    foreach (c.live[index]) begin
      packet_c p = c.live[index];
      if ((p.start < high) && (p.stop > low)) begin
        if (!p.dropped) begin
          p.may_open = (p.start + PKT_HDR_BYTES <= low);
          p.dropped  = 1'b1;
          dropped_model[c.tc]++;
        end
      end
    end
    if (high > c.loss_stop) begin
      c.loss_stop = high;
    end
  endfunction

  // Send the next cell of a context over a link or the loopback
  function automatic bit send_cell(context_c c);
    wire_cell_t wc;
    int         lane;
    longint     high;
    longint     low;
    int         payload;
    int         seq;
    if (cycle < c.hold_until) begin
      return 1'b0;
    end
    if (c.ready_cells.size() == 0) begin
      if (c.packets_left == 0) begin
        if (c.stream.size() > 0) begin
          cut_cell(c, c.stream.size());
        end else begin
          return 1'b0;
        end
      end else begin
        make_burst(c);
        if (c.ready_cells.size() == 0) begin
          return 1'b0;
        end
      end
    end
    wc      = c.ready_cells.pop_front();
    payload = int'(wc.data[95:88]);
    seq     = int'(wc.data[53:40]);
    high    = cell_end(c, wc);
    low     = high - payload;
    if (c.dev == OWN_DEV) begin
      lane = LOOPBACK;
    end else begin
      lane = c.wire_rr;
      for (int step = 0; step < LINKS; step++) begin
        if (!wire_down[(c.wire_rr + step) % LINKS]) begin
          lane = (c.wire_rr + step) % LINKS;
          break;
        end
      end
      c.wire_rr = (lane + 1) % LINKS;
    end
    c.cells_sent++;
    c.last_seq = seq;
    wc.lane = lane;
    if ((c.ctx == tail_ctx) && (cycle >= tail_from) && (cycle < tail_to)) begin
      mark_lost(c, low, high);
      return 1'b1;
    end
    if ((c.ctx == lose_ctx) && (seq >= lose_seq) && (wc.headers >= 3)) begin
      mark_lost(c, low, high);
      lose_ctx = -1;
      return 1'b1;
    end
    if ((scatter_rate > 0) && (cycle >= 3000) && (cycle < 20000) &&
        ((rnd() % 1000) < scatter_rate)) begin
      mark_lost(c, low, high);
      return 1'b1;
    end
    if ((lane == fail_wire) && (cycle >= fail_time) && (fail_count > 0)) begin
      mark_lost(c, low, high);
      if (fail_first < 0) begin
        fail_first = cycle;
      end
      fail_count--;
      if (fail_count == 0) begin
        wire_down[lane] = 1'b1;
      end
      return 1'b1;
    end
    wc.arrive = cycle + skew[lane];
    if (wc.arrive <= wire_last[lane]) begin
      wc.arrive = wire_last[lane] + 1;
    end
    wire_last[lane] = wc.arrive;
    wires[lane].push_back(wc);
    return 1'b1;
  endfunction

  // Cells leave the model in stream order, so the end of each cell is the
  // running sum of payloads sent so far
  longint sent_end [int];

  function automatic longint cell_end(context_c c, wire_cell_t wc);
    if (!sent_end.exists(c.ctx)) begin
      sent_end[c.ctx] = 0;
    end
    sent_end[c.ctx] += longint'(wc.data[95:88]);
    // Packets fully before this point can no longer be hit by a loss
    while ((c.live.size() > 0) && (c.live[0].stop <= sent_end[c.ctx] - longint'(wc.data[95:88]))) begin
      void'(c.live.pop_front());
    end
    return sent_end[c.ctx];
  endfunction

  // ---------------------------------------------------------------------------
  // Cell injection outside the model stream
  // ---------------------------------------------------------------------------

  function automatic void inject(int dev, int tc, int seq, int epoch, int lane);
    wire_cell_t   wc;
    byte unsigned payload[$];
    int           words;
    for (int b = 0; b < 40; b++) begin
      payload.push_back(8'(rnd()));
    end
    wc.data   = make_cell(dev, tc, seq, epoch, 0, 0, payload, words);
    wc.words  = words;
    wc.lane   = lane;
    wc.arrive = cycle;
    if (wc.arrive <= wire_last[lane]) begin
      wc.arrive = wire_last[lane] + 1;
    end
    wire_last[lane] = wc.arrive;
    wires[lane].push_back(wc);
  endfunction

  // ---------------------------------------------------------------------------
  // Link driver
  // ---------------------------------------------------------------------------

  int     drive_rr;
  bit     generating;
  longint cells_in;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cell_valid <= 1'b0;
    end else begin
      bit taken;
      taken = cell_valid && cell_ready;
      if (taken) begin
        cells_in    <= cells_in + 1;
        progress_in <= cycle;
        taken_at[int'(in_cell.data[23:16]) * CLASSES + int'(in_cell.data[39:32])] = cycle;
      end
      if (!cell_valid || taken) begin
        cell_valid <= 1'b0;
        for (int step = 0; step < WIRES; step++) begin
          int lane;
          lane = (drive_rr + step) % WIRES;
          if ((wires[lane].size() > 0) && (wires[lane][0].arrive <= cycle)) begin
            wire_cell_t wc;
            wc = wires[lane].pop_front();
            cell_valid <= 1'b1;
            in_cell.data  <= wc.data;
            in_cell.words <= CELL_WORDS_W'(wc.words);
            in_cell.link  <= (lane == LOOPBACK) ? LOOPBACK_LINK : LINK_W'(lane);
            drive_rr   <= (lane + 1) % WIRES;
            break;
          end
        end
      end
    end
  end

  // Sender pacing
  always @(posedge clk) begin
    if (rst_n && generating && ((rnd() % 1000) < rate_permille) && (ctx_order.size() > 0)) begin
      int start;
      start = rand_range(0, ctx_order.size() - 1);
      for (int step = 0; step < ctx_order.size(); step++) begin
        if (send_cell(ctxs[ctx_order[(start + step) % ctx_order.size()]])) begin
          break;
        end
      end
    end
    if (rst_n && (cycle % 2000 == 0)) begin
      for (int lane = 0; lane < LINKS; lane++) begin
        skew[lane] = rand_range(0, max_skew);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress scoreboard
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      beat_ready <= ((rnd() % 100) < ready_percent);
    end else begin
      beat_ready <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      check_beat(beat);
      beats_out    <= beats_out + 1;
      progress_out <= cycle;
    end
    if (rst_n) begin
      for (int tc = 0; tc < CLASSES; tc++) begin
        loss_counted[tc] += int'(stats.loss_drop[tc]);
        if (stats.loss_drop[tc] && (loss_first[tc] < 0)) begin
          loss_first[tc] = cycle;
        end
        if (stats.loss_drop[tc]) begin
          loss_last[tc] = cycle;
        end
      end
      window_counted   += int'(stats.drop_window);
      epoch_counted    += int'(stats.drop_epoch);
      unsynced_counted += int'(stats.drop_unsynced);
      released_counted += int'(stats.pkt_released);
      reset_counted    += int'(stats.reset_drop);
    end
  end

  function automatic void check_beat(egr_beat_t b);
    context_c c;
    int       id;
    int       count;
    if (!ctxs.exists(int'(b.ctx))) begin
      fail($sformatf("beat for unknown context %0d", b.ctx));
      return;
    end
    c = ctxs[int'(b.ctx)];
    if (b.tc != TC_W'(c.tc)) begin
      fail("beat class does not match its context");
    end
    if (b.drop) begin
      if (!b.eop) begin
        fail("drop without eop");
      end
      if (!c.open) begin
        fail($sformatf("ctx %0d drop with no packet open", c.ctx));
      end else if (!(c.open_pkt.dropped && c.open_pkt.may_open) && !c.open_pkt.optional) begin
        fail($sformatf("ctx %0d packet %0d dropped but sent whole by the model", c.ctx, c.open_pkt.index));
      end else begin
        void'(c.pending.pop_front());
      end
      c.open = 1'b0;
      return;
    end
    if (b.sop) begin
      if (c.open) begin
        fail($sformatf("ctx %0d sop inside packet %0d", c.ctx, c.open_pkt.index));
      end
      id = int'({b.src_sysport, b.egr_port});
      while ((c.pending.size() > 0) && (c.pending[0].id != id)) begin
        if (!c.pending[0].dropped && !c.pending[0].optional) begin
          fail($sformatf("ctx %0d packet %0d missing, got %0d", c.ctx, c.pending[0].index, id));
        end
        void'(c.pending.pop_front());
      end
      if (c.pending.size() == 0) begin
        fail($sformatf("ctx %0d unexpected packet id %0d", c.ctx, id));
        return;
      end
      if (c.pending[0].dropped && !c.pending[0].may_open && !c.pending[0].optional) begin
        fail($sformatf("ctx %0d packet %0d started although its header was lost", c.ctx, c.pending[0].index));
      end
      if (int'(b.length) != c.pending[0].length) begin
        fail($sformatf("ctx %0d packet %0d length %0d, expected %0d", c.ctx, c.pending[0].index,
                       b.length, c.pending[0].length));
      end
      c.open     = 1'b1;
      c.open_pkt = c.pending[0];
      c.open_off = 0;
      if ((c.loss_stop >= 0) && (c.open_pkt.start >= c.loss_stop) && (c.first_after_loss < 0)) begin
        c.first_after_loss = cycle;
      end
    end
    if (!c.open) begin
      fail($sformatf("ctx %0d data beat with no packet open", c.ctx));
      return;
    end
    count = int'(b.bytes);
    if (!b.eop && (count != BEAT_BYTES)) begin
      fail("short beat before the end of a packet");
    end
    if (c.open_off + count > c.open_pkt.length) begin
      fail($sformatf("ctx %0d packet %0d longer than sent", c.ctx, c.open_pkt.index));
      count = c.open_pkt.length - c.open_off;
    end
    for (int index = 0; index < count; index++) begin
      if (b.data[8*index+:8] != c.open_pkt.data[c.open_off+index]) begin
        fail($sformatf("ctx %0d packet %0d byte %0d differs", c.ctx, c.open_pkt.index,
                       c.open_off + index));
        break;
      end
    end
    c.open_off += count;
    if (b.eop) begin
      if (c.open_off != c.open_pkt.length) begin
        fail($sformatf("ctx %0d packet %0d ended at %0d of %0d", c.ctx, c.open_pkt.index,
                       c.open_off, c.open_pkt.length));
      end
      if (c.open_pkt.dropped && !c.open_pkt.optional) begin
        fail($sformatf("ctx %0d packet %0d delivered although a cell of it was lost", c.ctx,
                       c.open_pkt.index));
      end
      c.open_pkt.done = 1'b1;
      void'(c.pending.pop_front());
      c.open = 1'b0;
      delivered++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------

  function automatic bit model_idle();
    for (int lane = 0; lane < WIRES; lane++) begin
      if (wires[lane].size() > 0) begin
        return 1'b0;
      end
    end
    foreach (ctxs[key]) begin
      if ((ctxs[key].packets_left > 0) || (ctxs[key].ready_cells.size() > 0) ||
          (ctxs[key].stream.size() > 0)) begin
        return 1'b0;
      end
    end
    return !cell_valid;
  endfunction

  function automatic bit all_accounted();
    foreach (ctxs[key]) begin
      if (ctxs[key].open) begin
        return 1'b0;
      end
      foreach (ctxs[key].pending[index]) begin
        if (!ctxs[key].pending[index].dropped && !ctxs[key].pending[index].optional) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic int loss_expected(int tc);
    int count;
    count = dropped_model[tc];
    foreach (kept_old[tc][index]) begin
      if (!kept_old[tc][index].done && !kept_old[tc][index].dropped) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit losses_settled();
    for (int tc = 0; tc < CLASSES; tc++) begin
      if (loss_counted[tc] < loss_expected(tc)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic reset_dut();
    rst_n              = 1'b0;
    peer_reset_valid   = 1'b0;
    peer_reset_dev     = '0;
    peer_reset_restart = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_done(string name, int extra_wait);
    longint start;
    longint last;
    start = cycle;
    while (!model_idle() || !all_accounted() || !losses_settled() || (free_slots != (SLOT_W + 1)'(SLOTS))) begin
      @(posedge clk);
      last = (progress_in > progress_out) ? progress_in : progress_out;
      last = (last > start) ? last : start;
      if (cycle - last > IDLE_LIMIT) begin
        fail("no progress");
        break;
      end
    end
    repeat (extra_wait) @(posedge clk);
  endtask

  task automatic finish_test(string name);
    foreach (ctxs[key]) begin
      context_c c = ctxs[key];
      if (c.open) begin
        fail($sformatf("ctx %0d packet %0d left open", c.ctx, c.open_pkt.index));
      end
      foreach (c.pending[index]) begin
        if (!c.pending[index].dropped && !c.pending[index].optional) begin
          fail($sformatf("ctx %0d packet %0d never delivered", c.ctx, c.pending[index].index));
          break;
        end
      end
    end
    for (int tc = 0; tc < CLASSES; tc++) begin
      if ((loss_counted[tc] < loss_expected(tc)) || (loss_counted[tc] > loss_expected(tc) + loss_slack[tc])) begin
        fail($sformatf("class %0d loss drops %0d, expected %0d to %0d", tc, loss_counted[tc], loss_expected(tc),
                       loss_expected(tc) + loss_slack[tc]));
      end
    end
    if (window_counted != window_expected) begin
      fail($sformatf("window drops %0d, expected %0d", window_counted, window_expected));
    end
    if ((epoch_expected >= 0) && (epoch_counted != epoch_expected)) begin
      fail($sformatf("epoch drops %0d, expected %0d", epoch_counted, epoch_expected));
    end
    if (unsynced_counted != unsynced_expected) begin
      fail($sformatf("unsynced drops %0d, expected %0d", unsynced_counted, unsynced_expected));
    end
    if (released_counted != delivered) begin
      fail($sformatf("released count %0d, delivered %0d", released_counted, delivered));
    end
    if (free_slots != (SLOT_W + 1)'(SLOTS)) begin
      fail($sformatf("%0d slots free at the end of %0d", free_slots, SLOTS));
    end
    if (errors == 0) begin
      $display("PASS %s (%0d packets delivered, %0d lost, %0d cycles)", name, delivered,
               dropped_model[0] + dropped_model[1] + dropped_model[2] + dropped_model[3] +
               dropped_model[4] + dropped_model[5] + dropped_model[6] + dropped_model[7], cycle);
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_basic();
    int devices[3] = '{OWN_DEV, 3, 9};
    max_skew      = 600;
    rate_permille = 450;
    ready_percent = 70;
    foreach (devices[index]) begin
      for (int tc = 0; tc < 4; tc++) begin
        void'(add_context(devices[index], (tc * 3 + index) % CLASSES, 25, 1, MAX_PKT_BYTES, 4));
      end
    end
    generating = 1'b1;
    wait_done("basic", 100);
    finish_test("basic");
  endtask

  // Mostly small packets so that lost cells hold many packet ends and starts.
  // The cell lost is sequence lose_at of the first context; at 0 the packets
  // it holds come before any header that the context has seen.
  task automatic test_loss(string name, int packets, int lose_at);
    context_c c;
    max_skew      = 300;
    rate_permille = 400;
    ready_percent = 80;
    c = add_context(5, 2, packets, 1, 60, 8);
    void'(add_context(7, 6, 100, 1, 400, 4));
    lose_ctx   = c.ctx;
    lose_seq   = lose_at;
    generating = 1'b1;
    wait_done(name, 100);
    if (dropped_model[2] < 3) begin
      fail($sformatf("lost cell held only %0d packets", dropped_model[2]));
    end
    finish_test(name);
  endtask

  // A link fails with eight of its cells in flight. Every gap must be
  // skipped within about one timeout of the first.
  task automatic test_link_fail();
    context_c c;
    longint   recovery;
    max_skew      = 100;
    rate_permille = 330;
    ready_percent = 100;
    c = add_context(4, 1, 600, 2000, MAX_PKT_BYTES, 2);
    fail_wire  = 1;
    fail_time  = 3000;
    fail_count = 8;
    generating = 1'b1;
    wait_done("link_fail", 100);
    recovery = c.first_after_loss - fail_first;
    $display("  link failure: first loss at cycle %0d, first packet after the last gap at %0d (%0d cycles)",
             fail_first, c.first_after_loss, recovery);
    if ((c.first_after_loss < 0) || (recovery > longint'(cfg.loss_timeout) + 4 * longint'(cfg.loss_tick) + 1000)) begin
      fail($sformatf("recovery took %0d cycles", recovery));
    end
    finish_test("link_fail");
  endtask

  // Cells lost at random on every link, so that many contexts hold gaps and
  // expire in the same ticks
  task automatic test_scatter();
    max_skew      = 600;
    rate_permille = 600;
    ready_percent = 80;
    scatter_rate  = 10;
    for (int index = 0; index < 24; index++) begin
      void'(add_context(index % 4 + 1, (index / 4) % CLASSES, 100, 1, 3000, 4));
    end
    generating = 1'b1;
    wait_done("scatter", 100);
    finish_test("scatter");
  endtask

  // More than 2^14 cells on one context while skew keeps the buffer full
  task automatic test_wrap();
    max_skew      = 600;
    rate_permille = 450;
    ready_percent = 100;
    void'(add_context(2, 3, 3000, 600, 2400, 6));
    generating = 1'b1;
    wait_done("wrap", 100);
    if (ctxs[2 * CLASSES + 3].cells_sent <= SEQ_MOD) begin
      fail($sformatf("only %0d cells sent, no sequence wrap", ctxs[2 * CLASSES + 3].cells_sent));
    end
    finish_test("wrap");
  endtask

  // Stale epoch, unsynced source and out-of-window cells among good traffic
  task automatic test_drops();
    context_c c;
    max_skew      = 300;
    rate_permille = 300;
    ready_percent = 60;
    c = add_context(6, 4, 120, 1, 3000, 3);
    void'(add_context(OWN_DEV, 5, 60, 1, 3000, 3));
    peer_synced[11] = 1'b0;
    generating = 1'b1;
    repeat (3000) @(posedge clk);
    for (int n = 0; n < 5; n++) begin
      inject(6, 4, c.last_seq, int'(rx_epoch[6]) ^ 1, 0);
      epoch_expected++;
      inject(11, 0, 0, int'(rx_epoch[11]), 1);
      unsynced_expected++;
      inject(6, 4, (c.last_seq + SEQ_MOD - 3000) % SEQ_MOD, int'(rx_epoch[6]), 2);
      window_expected++;
      repeat (300) @(posedge clk);
    end
    wait_done("drops", 100);
    finish_test("drops");
  endtask

  // One context at full rate, measured at the egress
  task automatic test_throughput();
    longint beats_start;
    longint cycle_start;
    real    rate;
    max_skew      = 0;
    rate_permille = 1000;
    ready_percent = 100;
    void'(add_context(8, 0, 250, MAX_PKT_BYTES - 1000, MAX_PKT_BYTES, 8));
    generating = 1'b1;
    repeat (2000) @(posedge clk);
    beats_start = beats_out;
    cycle_start = cycle;
    repeat (8000) @(posedge clk);
    rate = real'(beats_out - beats_start) / real'(cycle - cycle_start);
    $display("  throughput: %0.3f beats per cycle, %0.1f Gb/s at 600 MHz", rate,
             rate * BEAT_BYTES * 8.0 * 0.6);
    if (rate * BEAT_BYTES * 8.0 * 0.6 < 400.0) begin
      fail("one context below 400 Gb/s");
    end
    wait_done("throughput", 100);
    finish_test("throughput");
  endtask

  // A peer resets in mid-traffic. Its old packets may still complete or be
  // dropped, its stale cells are dropped, and its new traffic is exact. A
  // kept session end leaves the sender's packet index running, and every
  // old packet that is not delivered counts once as lost.
  function automatic void restart(context_c c, int epoch, int packets, longint hold, bit keep = 1'b0);
    foreach (c.pending[index]) begin
      c.pending[index].optional = 1'b1;
      if (keep) begin
        kept_old[c.tc].push_back(c.pending[index]);
      end
    end
    c.ready_cells.delete();
    c.stream.delete();
    c.hdr_pos.delete();
    c.hdr_index.delete();
    c.live.delete();
    c.seq          = 0;
    if (!keep) begin
      c.pkt_index = 0;
    end
    c.epoch        = epoch;
    c.packets_left = packets;
    c.hold_until   = hold;
    sent_end[c.ctx] = c.base;
  endfunction

  // The restart form starts the sender's packet index at 0, and the kept
  // form lets it run on. In the kept form the last cells of one context
  // before the reset are lost as well, so that packets end the session
  // unseen behind the stream and only the first header after it counts them.
  task automatic test_reset(string name, bit keep);
    context_c first;
    context_c second;
    int       epoch;
    max_skew      = 300;
    rate_permille = 450;
    ready_percent = 70;
    first  = add_context(5, 0, 60, 1, 5000, 3);
    second = add_context(5, 6, 60, 1, 5000, 3);
    void'(add_context(7, 2, 80, 1, 5000, 3));
    generating = 1'b1;
    if (keep) begin
      tail_ctx  = first.ctx;
      tail_from = 2600;
      tail_to   = 3001;
    end
    repeat (3000) @(posedge clk);
    @(negedge clk);
    epoch              = (int'(rx_epoch[5]) + 1) % 4;
    rx_epoch[5]        = EPOCH_W'(epoch);
    peer_reset_valid   = 1'b1;
    peer_reset_dev     = DEV_W'(5);
    peer_reset_restart = !keep;
    restart(first, epoch, 40, cycle + 600, keep);
    restart(second, epoch, 40, cycle + 600, keep);
    @(negedge clk);
    peer_reset_valid   = 1'b0;
    peer_reset_restart = 1'b0;
    epoch_expected     = -1;
    wait_done(name, 100);
    if (epoch_counted + reset_counted == 0) begin
      fail("peer reset dropped nothing");
    end
    if (keep && (loss_expected(0) - dropped_model[0] == 0)) begin
      fail("no old packet of class 0 left undelivered, so the kept count was not met");
    end
    $display("  peer reset: %0d stale cells dropped at the input, %0d cells flushed, %0d and %0d old packets counted lost",
             epoch_counted, reset_counted, loss_counted[0], loss_counted[6]);
    finish_test(name);
  endtask

  // A peer resets, the flush of its contexts waits behind a release that the
  // stalled egress holds, and cells of its next session wait at the input.
  // The peer then resets again. The waiting cells belong to the session that
  // ended, so they are dropped and their slots freed, and the traffic of the
  // third session is exact.
  // In the kept form the first reset keeps the packet indexes and the second
  // restarts them while the flush of the first is still in its pass. Every
  // class then starts afresh, so the index 0 of the third session counts
  // nothing, and only the open packets of the kept flush may count.
  task automatic test_reset_twice(string name, bit keep_first);
    context_c first;
    context_c second;
    int       epoch;
    max_skew      = 300;
    rate_permille = 450;
    ready_percent = 70;
    first  = add_context(5, 0, 80, 1, 5000, 3);
    second = add_context(5, 6, 80, 1, 5000, 3);
    generating = 1'b1;
    repeat (3000) @(posedge clk);
    ready_percent = 0;
    repeat (200) @(posedge clk);

    @(negedge clk);
    epoch              = (int'(rx_epoch[5]) + 1) % 4;
    rx_epoch[5]        = EPOCH_W'(epoch);
    peer_reset_valid   = 1'b1;
    peer_reset_dev     = DEV_W'(5);
    peer_reset_restart = !keep_first;
    restart(first, epoch, 20, cycle + 50, keep_first);
    restart(second, epoch, 20, cycle + 50, keep_first);
    @(negedge clk);
    peer_reset_valid   = 1'b0;
    peer_reset_restart = 1'b0;
    repeat (400) @(posedge clk);
    if (!dut.flush_pending_r[5] || !dut.a0_valid_r || (int'(dut.a0_r.src_dev) != 5)) begin
      fail("no cell of the second session waits behind the flush");
    end

    if (keep_first && !dut.flush_keep_r) begin
      fail("the first flush pass does not keep the indexes");
    end

    // The restart ends the kept session too, so its packets become optional
    @(negedge clk);
    epoch              = (epoch + 1) % 4;
    rx_epoch[5]        = EPOCH_W'(epoch);
    peer_reset_valid   = 1'b1;
    peer_reset_restart = 1'b1;
    restart(first, epoch, 60, cycle + 600);
    restart(second, epoch, 60, cycle + 600);
    if (keep_first) begin
      kept_old[0].delete();
      kept_old[6].delete();
      loss_slack[0] = 1;
      loss_slack[6] = 1;
    end
    @(negedge clk);
    peer_reset_valid   = 1'b0;
    peer_reset_restart = 1'b0;
    ready_percent      = 70;
    epoch_expected     = -1;
    wait_done(name, 100);
    $display("  two peer resets: %0d stale cells dropped at the input, %0d cells flushed, %0d and %0d counted lost",
             epoch_counted, reset_counted, loss_counted[0], loss_counted[6]);
    finish_test(name);
  endtask

  // Loss tick period: loss_tick, but never below loss_timeout / 8 + 1
  function automatic longint tick_period();
    longint lowest;
    lowest = longint'(cfg.loss_timeout) / 8 + 1;
    return (longint'(cfg.loss_tick) < lowest) ? lowest : longint'(cfg.loss_tick);
  endfunction

  // Cells of a packet stop and nothing follows on its context. The loss
  // timeout must count the packet between loss_timeout and loss_timeout
  // plus one tick after its last turn, which ends a few tens of cycles after
  // the last kept cell is taken. In the first context the kept cells end on
  // a beat boundary (1,408 bytes of a 1,500-byte packet in six cells), in
  // the second they end inside the next packet header, and in the third
  // just after it. In the fourth the missing cell arrives after the count
  // and is freed without a second count.
  task automatic test_tail();
    localparam int TURN_MARGIN = 100;
    context_c   beat_end;
    context_c   split_header;
    context_c   after_header;
    context_c   late_cell;
    context_c   tails[4];
    int         keep[4];
    wire_cell_t held;
    int         held_lane;
    longint     tick;
    longint     low_bound;
    longint     high_bound;
    longint     start;
    max_skew      = 0;
    rate_permille = 0;
    ready_percent = 100;
    tick = tick_period();
    low_bound  = longint'(cfg.loss_timeout);
    high_bound = longint'(cfg.loss_timeout) + tick + TURN_MARGIN;

    beat_end     = add_context(5, 1, 0, 1, 1, 1);
    split_header = add_context(5, 2, 0, 1, 1, 1);
    after_header = add_context(5, 4, 0, 1, 1, 1);
    late_cell    = add_context(7, 5, 0, 1, 1, 1);
    add_packet(beat_end, 1500);
    add_packet(split_header, CELL_MAX_PAYLOAD - PKT_HDR_BYTES - PKT_HDR_BYTES / 2);
    add_packet(split_header, 1000);
    add_packet(after_header, CELL_MAX_PAYLOAD - 2 * PKT_HDR_BYTES);
    add_packet(after_header, 1000);
    add_packet(late_cell, 1500);
    tails = '{beat_end, split_header, after_header, late_cell};
    keep  = '{6, 1, 1, 6};

    // Cells over the links in turn, the lost ones marked in the model
    held_lane = -1;
    foreach (tails[index]) begin
      context_c c = tails[index];
      while (c.stream.size() > 0) begin
        cut_cell(c, (c.stream.size() < CELL_MAX_PAYLOAD) ? c.stream.size() : CELL_MAX_PAYLOAD);
      end
      while (c.ready_cells.size() > 0) begin
        wire_cell_t wc;
        longint     high;
        int         seq;
        int         lane;
        wc   = c.ready_cells.pop_front();
        seq  = int'(wc.data[53:40]);
        high = cell_end(c, wc);
        lane = (c.ctx + seq) % LINKS;
        c.cells_sent++;
        c.last_seq = seq;
        if (seq >= keep[index]) begin
          mark_lost(c, high - longint'(wc.data[95:88]), high);
          if (c == late_cell) begin
            held      = wc;
            held_lane = lane;
          end
          continue;
        end
        wc.lane   = lane;
        wc.arrive = (cycle > wire_last[lane]) ? cycle : wire_last[lane] + 1;
        wire_last[lane] = wc.arrive;
        wires[lane].push_back(wc);
      end
    end
    if ((keep[0] * CELL_MAX_PAYLOAD - PKT_HDR_BYTES) % BEAT_BYTES != 0) begin
      fail("the kept cells of the first context do not end on a beat boundary");
    end

    // Each class counts its packet once, within the timeout window
    start = cycle;
    while ((cycle - start < 4 * high_bound) &&
           ((loss_first[1] < 0) || (loss_first[2] < 0) || (loss_first[4] < 0) || (loss_first[5] < 0))) begin
      @(posedge clk);
    end
    foreach (tails[index]) begin
      context_c c = tails[index];
      longint   delay;
      if (loss_first[c.tc] < 0) begin
        fail($sformatf("ctx %0d tail packet not counted within %0d cycles", c.ctx, cycle - start));
        continue;
      end
      delay = loss_first[c.tc] - taken_at[c.ctx];
      $display("  ctx %0d class %0d: %0d cells kept, counted %0d cycles after the last was taken",
               c.ctx, c.tc, keep[index], delay);
      if ((delay < low_bound) || (delay > high_bound)) begin
        fail($sformatf("ctx %0d counted after %0d cycles, expected %0d to %0d", c.ctx, delay, low_bound,
                       high_bound));
      end
      if (loss_counted[c.tc] != 1) begin
        fail($sformatf("class %0d counted %0d losses, expected 1", c.tc, loss_counted[c.tc]));
      end
    end

    // The missing cell of the last context arrives late
    if (held_lane < 0) begin
      fail("no cell held back");
    end else begin
      held.lane   = held_lane;
      held.arrive = (cycle > wire_last[held_lane]) ? cycle : wire_last[held_lane] + 1;
      wire_last[held_lane] = held.arrive;
      wires[held_lane].push_back(held);
    end
    wait_done("tail", 2 * int'(high_bound));
    if (taken_at[late_cell.ctx] < loss_first[late_cell.tc]) begin
      fail("the late cell was not taken after the count");
    end
    finish_test("tail");
  endtask

  // ---------------------------------------------------------------------------
  // Open packets cut after their first cell
  // ---------------------------------------------------------------------------

  wire_cell_t withheld [int][$];

  function automatic void queue_cell(wire_cell_t wc);
    wc.arrive = (cycle > wire_last[wc.lane]) ? cycle : wire_last[wc.lane] + 1;
    wire_last[wc.lane] = wc.arrive;
    wires[wc.lane].push_back(wc);
  endfunction

  // One packet of which only the first cell is sent over the lane. The
  // rest is marked lost and kept back for release_tail.
  function automatic void send_tail(context_c c, int length, int lane);
    bit first;
    add_packet(c, length);
    while (c.stream.size() > 0) begin
      cut_cell(c, (c.stream.size() < CELL_MAX_PAYLOAD) ? c.stream.size() : CELL_MAX_PAYLOAD);
    end
    first = 1'b1;
    while (c.ready_cells.size() > 0) begin
      wire_cell_t wc;
      longint     high;
      wc   = c.ready_cells.pop_front();
      high = cell_end(c, wc);
      c.cells_sent++;
      c.last_seq = int'(wc.data[53:40]);
      wc.lane    = lane;
      if (!first) begin
        mark_lost(c, high - longint'(wc.data[95:88]), high);
        withheld[c.ctx].push_back(wc);
        continue;
      end
      first = 1'b0;
      queue_cell(wc);
    end
  endfunction

  // The held cells arrive after the count. The context hunts for a header
  // by then and frees them without a second count.
  function automatic void release_tail(context_c c);
    while (withheld[c.ctx].size() > 0) begin
      queue_cell(withheld[c.ctx].pop_front());
    end
  endfunction

  // Every class of the list counts one more loss, or the wait gives up
  task automatic wait_losses(int classes[$], int counted[CLASSES], longint limit);
    longint start;
    bit     waiting;
    start = cycle;
    do begin
      @(posedge clk);
      waiting = 1'b0;
      foreach (classes[index]) begin
        if (loss_counted[classes[index]] <= counted[classes[index]]) begin
          waiting = 1'b1;
        end
      end
    end while (waiting && (cycle - start < limit));
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_freed(longint limit);
    longint start;
    start = cycle;
    while ((!model_idle() || (free_slots != (SLOT_W + 1)'(SLOTS))) && (cycle - start < limit)) begin
      @(posedge clk);
    end
  endtask

  // One packet per context delivered whole, so each has resumed
  function automatic void send_whole(context_c c, int length, int lane);
    add_packet(c, length);
    while (c.stream.size() > 0) begin
      cut_cell(c, (c.stream.size() < CELL_MAX_PAYLOAD) ? c.stream.size() : CELL_MAX_PAYLOAD);
    end
    while (c.ready_cells.size() > 0) begin
      wire_cell_t wc;
      wc = c.ready_cells.pop_front();
      void'(cell_end(c, wc));
      c.cells_sent++;
      c.last_seq = int'(wc.data[53:40]);
      wc.lane    = lane;
      queue_cell(wc);
    end
  endfunction

  // Three contexts, the last of them the highest of the build, leave a
  // packet open in consecutive cycles, so their timers mostly expire on one
  // tick. The lowest context must count first. Timers that fall on two
  // ticks expire in the same order, because the lower contexts are stamped
  // first.
  task automatic test_expire_order();
    localparam int ROUNDS = 3;
    context_c   order[3];
    int         classes[$];
    int         counted[CLASSES];
    longint     tick;
    longint     limit;
    max_skew      = 0;
    rate_permille = 0;
    ready_percent = 100;
    tick = tick_period();
    limit = 4 * (longint'(cfg.loss_timeout) + tick);

    order[0] = add_context(1, 0, 0, 1, 1, 1);
    order[1] = add_context(DEVICES / 2, 3, 0, 1, 1, 1);
    order[2] = add_context(DEVICES - 1, CLASSES - 1, 0, 1, 1, 1);
    foreach (order[index]) begin
      classes.push_back(order[index].tc);
    end

    for (int round = 0; round < ROUNDS; round++) begin
      repeat (rand_range(1, int'(tick))) @(posedge clk);
      counted = loss_counted;
      foreach (order[index]) begin
        send_tail(order[index], 1500, 0);
      end
      wait_losses(classes, counted, limit);
      $display("  round %0d: contexts %0d, %0d and %0d counted at cycles %0d, %0d and %0d", round,
               order[0].ctx, order[1].ctx, order[2].ctx, loss_last[order[0].tc], loss_last[order[1].tc],
               loss_last[order[2].tc]);
      foreach (order[index]) begin
        if (loss_counted[order[index].tc] != counted[order[index].tc] + 1) begin
          fail($sformatf("round %0d: ctx %0d counted %0d losses, expected 1", round, order[index].ctx,
                         loss_counted[order[index].tc] - counted[order[index].tc]));
        end
      end
      for (int index = 1; index < 3; index++) begin
        if (loss_last[order[index].tc] <= loss_last[order[index-1].tc]) begin
          fail($sformatf("round %0d: ctx %0d counted before ctx %0d", round, order[index].ctx,
                         order[index-1].ctx));
        end
      end
      foreach (order[index]) begin
        release_tail(order[index]);
      end
      wait_freed(limit);
    end

    foreach (order[index]) begin
      send_whole(order[index], 700, 1);
    end
    wait_done("expire_order", 100);
    finish_test("expire_order");
  endtask

  // With loss_tick below the floor the tick period is loss_timeout / 8 + 1.
  // Expiry happens only on ticks, so on an idle unit every loss count of a
  // lone context falls a whole number of tick periods after the first, give
  // or take the small spread of its turn.
  task automatic test_tick();
    localparam int ROUNDS = 6;
    localparam int SPREAD = 3;
    context_c   c;
    int         classes[$];
    int         counted[CLASSES];
    longint     tick;
    longint     limit;
    longint     first_count;
    longint     phase;
    longint     delay;
    max_skew      = 0;
    rate_permille = 0;
    ready_percent = 100;
    cfg.loss_tick = cfg.loss_timeout / 16;
    tick = longint'(cfg.loss_timeout) / 8 + 1;
    if (longint'(cfg.loss_tick) >= tick) begin
      fail("loss_tick is not below the floor");
    end
    limit = 4 * (longint'(cfg.loss_timeout) + tick);
    repeat (100) @(posedge clk);

    c = add_context(2, 1, 0, 1, 1, 1);
    classes.push_back(c.tc);
    first_count = -1;
    for (int round = 0; round < ROUNDS; round++) begin
      repeat (rand_range(1, int'(tick))) @(posedge clk);
      counted = loss_counted;
      send_tail(c, 1500, 2);
      wait_losses(classes, counted, limit);
      if (loss_counted[c.tc] != counted[c.tc] + 1) begin
        fail($sformatf("round %0d: %0d losses counted, expected 1", round, loss_counted[c.tc] - counted[c.tc]));
      end else begin
        delay = loss_last[c.tc] - taken_at[c.ctx];
        if (first_count < 0) begin
          first_count = loss_last[c.tc];
        end
        phase = (loss_last[c.tc] - first_count) % tick;
        $display("  round %0d: counted %0d cycles after the cell was taken, %0d cycles past a whole tick",
                 round, delay, phase);
        if ((delay < longint'(cfg.loss_timeout)) || (delay > longint'(cfg.loss_timeout) + tick + 100)) begin
          fail($sformatf("round %0d: counted after %0d cycles, expected %0d to %0d", round, delay,
                         cfg.loss_timeout, longint'(cfg.loss_timeout) + tick + 100));
        end
        if ((phase > SPREAD) && (phase < tick - SPREAD)) begin
          fail($sformatf("round %0d: count %0d cycles off the tick period of %0d", round, phase, tick));
        end
      end
      release_tail(c);
      wait_freed(limit);
    end

    send_whole(c, 700, 2);
    wait_done("tick", 100);
    finish_test("tick");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string       name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) begin
      name = "basic";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = rng_state ^ (longint'(seed) * 64'h2545F4914F6CDD1D);
    end
    cfg              = '0;
    cfg.loss_timeout = LOSS_TIMEOUT_RESET;
    cfg.loss_tick    = LOSS_TICK_RESET;
    cfg.reo_quota    = REO_QUOTA_RESET;
    for (int dev = 0; dev < DEVICES; dev++) begin
      rx_epoch[dev] = EPOCH_W'(dev % 4);
    end
    peer_synced   = '1;
    cycle         = 0;
    progress_in   = 0;
    progress_out  = 0;
    lose_ctx      = -1;
    fail_wire     = -1;
    scatter_rate  = 0;
    fail_count    = 0;
    fail_first    = -1;
    tail_ctx      = -1;
    tail_from     = 0;
    tail_to       = 0;
    for (int tc = 0; tc < CLASSES; tc++) begin
      loss_slack[tc] = 0;
      loss_first[tc] = -1;
      loss_last[tc]  = -1;
    end
    generating    = 1'b0;
    cell_valid    = 1'b0;
    for (int lane = 0; lane < WIRES; lane++) begin
      skew[lane]      = 0;
      wire_last[lane] = 0;
      wire_down[lane] = 1'b0;
    end
    reset_dut();
    case (name)
      "basic":      test_basic();
      "loss":       test_loss("loss", 400, 37);
      "loss_first": test_loss("loss_first", 300, 0);
      "link_fail":  test_link_fail();
      "scatter":    test_scatter();
      "wrap":       test_wrap();
      "drops":      test_drops();
      "throughput": test_throughput();
      "reset":      test_reset("reset", 1'b0);
      "reset_keep": test_reset("reset_keep", 1'b1);
      "reset_twice": test_reset_twice("reset_twice", 1'b0);
      "reset_keep_restart": test_reset_twice("reset_keep_restart", 1'b1);
      "tail":       test_tail();
      "expire_order": test_expire_order();
      "tick":       test_tick();
      default: begin
        $display("FAIL %s: unknown test", name);
        errors++;
      end
    endcase
    $finish;
  end

  final begin
    if (errors != 0) begin
      $fatal(1, "tb_pk_reo: %0d errors", errors);
    end
  end

endmodule

// =============================================================================
// tb_pk_seg.sv : segmenter under peer resets, discard and packet index
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_seg;
  import pk_pkg::*;
  import tb_seg_model_pkg::*;

  localparam build_t           BUILD    = make_build(TOPO_FABRIC, PROFILE_REDUCED);
  localparam int unsigned      DEVICES  = BUILD.devices;
  localparam logic [DEV_W-1:0] OWN_DEV  = 7'd1;
  localparam int               FIRST    = 2;
  localparam int               COUNT    = 3;
  localparam int               WATCHDOG = 20000;
  localparam int               POOLS    = cell_pools(BUILD);

  // ---------------------------------------------------------------------------
  // Clock, reset and test control
  // ---------------------------------------------------------------------------

  logic            clk;
  logic            rst_n;
  longint unsigned cyc = 0;
  string           test_name;
  int              errors = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string reason);
    if (errors < 10) begin
      $display("ERROR %s: %s (cycle %0d)", test_name, reason, cyc);
    end
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  regs_cfg_t                             cfg;
  logic                                  beat_valid;
  logic                                  beat_ready;
  seg_beat_t                             beat;
  logic                                  out_valid;
  logic                                  out_ready;
  cell_t                                 out_cell;
  logic      [ POOL_W-1:0]               out_pool;
  logic                                  ret_valid;
  pool_ret_t                             ret;
  logic      [DEVICES-1:0][EPOCH_W-1:0]  epoch;
  logic                                  reset_valid;
  logic      [  DEV_W-1:0]               reset_dev;
  logic                                  reset_restart;
  seg_stats_t                            stats;

  pk_seg #(
    .BUILD(BUILD)
  ) u_seg (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_cfg             (cfg),
    .i_beat_valid      (beat_valid),
    .o_beat_ready      (beat_ready),
    .i_beat            (beat),
    .o_cell_valid      (out_valid),
    .i_cell_ready      (out_ready),
    .o_cell            (out_cell),
    .o_cell_pool       (out_pool),
    .o_pool_ret_valid  (ret_valid),
    .o_pool_ret        (ret),
    .i_tx_epoch        (epoch),
    .i_peer_reset_valid(reset_valid),
    .i_peer_reset_dev  (reset_dev),
    .i_peer_reset_restart(reset_restart),
    .o_stats           (stats)
  );

  // ---------------------------------------------------------------------------
  // Pool of every stream byte
  // ---------------------------------------------------------------------------

  class pool_trace;
    byte unsigned pools[MODEL_CTXS][$];

    function void add(int c, int bytes, int pool);
      repeat (bytes) pools[c].push_back(byte'(pool));
    endfunction

    // Every byte of a cell must come from a burst of the cell's pool
    function string check(int c, int payload, int pool);
      for (int b = 0; b < payload; b++) begin
        int expect_pool;
        if (pools[c].size() == 0) return "pool trace shorter than the stream";
        expect_pool = int'(pools[c].pop_front());
        if (expect_pool != pool) return $sformatf("cell in pool %0d holds bytes of pool %0d", pool, expect_pool);
      end
      return "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Sessions
  // ---------------------------------------------------------------------------

  // One model per device and generation. The epoch of a device is its
  // generation modulo four, so a cell's epoch names its session. The model
  // counts packet indexes from the session's start, and the first cell of a
  // context gives that start where it is not known: 0 after a restart, and
  // after a continued reset whatever the old session had reached.
  seg_model  sessions   [int];
  bit        restarted  [int];
  longint    start_of   [longint];
  int        resets_kept = 0;
  pool_trace traces     [int];
  int        gen        [DEVICES];
  seg_beat_t beat_q     [$];
  int        session_q  [$];
  int        ready_pct  = 90;
  longint    discarded  = 0;
  int        resets     = 0;
  int        resets_hit = 0;
  longint    cells_checked = 0;

  // Pool units per pool: reserved with a packet's first beat, then spent on
  // a cell or returned
  int        dev_pool   [DEVICES];
  int        overhead   = 0;
  longint    reserved   [POOLS];
  longint    spent      [POOLS];
  longint    returned   [POOLS];
  longint    returns    = 0;

  function automatic int session_key(int dev, int generation);
    return dev * 4096 + generation;
  endfunction

  function automatic seg_model session(int dev, int generation);
    int key;
    key = session_key(dev, generation);
    if (!sessions.exists(key)) sessions[key] = new($sformatf("device %0d generation %0d", dev, generation));
    return sessions[key];
  endfunction

  function automatic longint start_key(int key, int c);
    return longint'(key) * MODEL_CTXS + longint'(c);
  endfunction

  function automatic bit starts_at_zero(int key);
    return (key % 4096 == 0) || (restarted.exists(key) && restarted[key]);
  endfunction

  // The cell's index relative to its session's start, as the model counts
  function automatic cell_t relative_index(int key, cell_t sent);
    cell_hdr_t hdr;
    longint    sk;
    cell_t     shifted;
    hdr = sent.data[WORD_W-1:0];
    sk  = start_key(key, seg_model::context_of(hdr.dst_dev, hdr.tc));
    if (!start_of.exists(sk)) start_of[sk] = starts_at_zero(key) ? 0 : longint'(hdr.pkt_index);
    hdr.pkt_index = hdr.pkt_index - PKT_INDEX_W'(start_of[sk]);
    shifted       = sent;
    shifted.data[WORD_W-1:0] = hdr;
    return shifted;
  endfunction

  function automatic pool_trace trace(int dev, int generation);
    int key;
    key = session_key(dev, generation);
    if (!traces.exists(key)) traces[key] = new();
    return traces[key];
  endfunction

  // Units that pk_buf reserves for a packet, from its cost (length plus
  // the packet overhead register)
  function automatic int packet_cells(int length);
    return (length + overhead + PKT_HDR_BYTES + CELL_MAX_PAYLOAD - 1) / CELL_MAX_PAYLOAD;
  endfunction

  // A burst takes its device's pool, which now and then moves, so that
  // bursts of one context meet on different pools
  function automatic int burst_pool(int dev);
    if ($urandom_range(3) == 0) dev_pool[dev] = $urandom_range(POOLS - 1, 1);
    return dev_pool[dev];
  endfunction

  function automatic int draw_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 40) return $urandom_range(40, 1);
    if (pick < 60) return $urandom_range(128, 41);
    if (pick < 85) return $urandom_range(1000, 129);
    return $urandom_range(MAX_PKT_BYTES, 1001);
  endfunction

  // One burst to one context, tagged with the device's generation now
  function automatic void add_burst(int dev, int tc, int packets);
    int pool;
    pool = burst_pool(dev);
    for (int p = 0; p < packets; p++) begin
      int length;
      int left;
      int cells;
      length = draw_length();
      left   = length;
      cells  = packet_cells(length);
      while (left > 0) begin
        seg_beat_t b;
        b = '0;
        for (int w = 0; w < BEAT_W / 32; w++) b.data[32*w+:32] = $urandom();
        b.bytes     = BEAT_CNT_W'((left > BEAT_BYTES) ? BEAT_BYTES : left);
        b.sop       = left == length;
        b.eop       = left <= BEAT_BYTES;
        b.burst_end = b.eop && p == packets - 1;
        b.dst_dev   = DEV_W'(dev);
        b.tc        = TC_W'(tc);
        b.dst_port  = PORT_W'($urandom());
        b.src_port  = PORT_W'($urandom());
        b.length    = LEN_W'(length);
        b.mc        = $urandom_range(7) == 0;
        b.gen       = VOQ_GEN_W'(gen[dev]);
        b.pool      = POOL_W'(pool);
        b.cells     = PKT_CELLS_W'(cells);
        beat_q.push_back(b);
        session_q.push_back(gen[dev]);
        left -= BEAT_BYTES;
      end
    end
  endfunction

  // The tag has three bits, so a device resets at most six times while
  // beats of one of its generations wait, as in the device, where the
  // packets popped before a reset drain long before the next ones
  function automatic bit may_reset(int dev);
    foreach (session_q[k]) begin
      if (int'(beat_q[k].dst_dev) == dev && session_q[k] + 6 <= gen[dev]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A reset of a device in this cycle: its generation and epoch advance
  // together, as pk_ctl moves the epoch with the reset pulse. A restart
  // comes with one reset in three.
  task automatic peer_reset(int dev);
    bit restart;
    restart = ($urandom_range(2) == 0);
    while (!may_reset(dev)) @(posedge clk);
    for (int k = 0; k < session_q.size(); k++) begin
      if (int'(beat_q[k].dst_dev) == dev) begin
        resets_hit++;
        break;
      end
    end
    gen[dev]++;
    resets++;
    if (!restart) resets_kept++;
    restarted[session_key(dev, gen[dev])] = restart;
    reset_valid   <= 1'b1;
    reset_dev     <= DEV_W'(dev);
    reset_restart <= restart;
    epoch[dev]    <= EPOCH_W'(gen[dev]);
    @(posedge clk);
    reset_valid   <= 1'b0;
    reset_restart <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Drive and check
  // ---------------------------------------------------------------------------

  longint unsigned last_progress = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      string reason;
      if (beat_valid && beat_ready) begin
        session(int'(beat.dst_dev), session_q[0]).add_beat(beat, OWN_DEV);
        trace(int'(beat.dst_dev), session_q[0]).add(seg_model::context_of(beat.dst_dev, beat.tc),
                                                    int'(beat.bytes) + (beat.sop ? PKT_HDR_BYTES : 0),
                                                    int'(beat.pool));
        if (beat.sop) reserved[beat.pool] += longint'(beat.cells);
        void'(beat_q.pop_front());
        void'(session_q.pop_front());
        last_progress = cyc;
      end
      if ((!beat_valid || beat_ready) && beat_q.size() > 0) begin
        beat_valid <= 1'b1;
        beat       <= beat_q[0];
      end else if (!beat_valid || beat_ready) begin
        beat_valid <= 1'b0;
      end
      if (out_valid && out_ready) begin
        cell_hdr_t hdr;
        int        dev;
        int        owner;
        hdr   = out_cell.data[WORD_W-1:0];
        dev   = int'(hdr.dst_dev);
        owner = -1;
        for (int g = gen[dev]; g >= 0 && g + 4 > gen[dev]; g--) begin
          if (EPOCH_W'(g) == hdr.epoch) begin
            owner = g;
            break;
          end
        end
        if (owner < 0) begin
          fail($sformatf("cell to device %0d with epoch %0d of no recent session", dev, hdr.epoch));
        end else begin
          reason = session(dev, owner).check_cell(relative_index(session_key(dev, owner), out_cell), OWN_DEV,
                                                  hdr.epoch);
          if (reason == "") begin
            reason = trace(dev, owner).check(seg_model::context_of(hdr.dst_dev, hdr.tc), int'(hdr.payload_bytes),
                                             int'(out_pool));
          end
          if (reason != "") fail($sformatf("device %0d generation %0d: %s", dev, owner, reason));
        end
        if (int'(out_pool) < POOLS) spent[out_pool]++;
        else fail($sformatf("cell in pool %0d, beyond the build", out_pool));
        last_progress = cyc;
      end

      // Returns
      if (ret_valid) begin
        returns++;
        if (ret.cells == '0) fail($sformatf("return of no units to pool %0d", ret.pool));
        if (int'(ret.pool) < POOLS) returned[ret.pool] += longint'(ret.cells);
        else fail($sformatf("return to pool %0d, beyond the build", ret.pool));
      end
      for (int p = 0; p < POOLS; p++) begin
        if (spent[p] + returned[p] > reserved[p]) begin
          fail($sformatf("pool %0d: %0d units spent and %0d returned, %0d reserved", p, spent[p], returned[p],
                         reserved[p]));
        end
      end
      out_ready <= $urandom_range(99) < ready_pct;
      discarded  += longint'(stats.pkt_discarded);
      if (cyc - last_progress > WATCHDOG && (beat_q.size() > 0 || beat_valid)) begin
        fail("no progress");
        last_progress = cyc;
      end
    end
  end

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // One packet more to every context, so that each chain ends on a session
  // whose start is seen
  task automatic drain();
    for (int dev = FIRST; dev < FIRST + COUNT; dev++)
      for (int tc = 0; tc < CLASSES; tc++) add_burst(dev, tc, 1);
    while ((beat_q.size() > 0 || beat_valid) && errors == 0) @(posedge clk);
    ready_pct = 100;
    run_cycles(50);
  endtask

  // Packet headers of old sessions that never left in a cell. Each one was
  // either discarded before it took an index, or placed in the open cell
  // that the reset emptied, which moves the index on.
  longint unsent     = 0;
  longint skipped    = 0;
  longint unknown    = 0;

  // Walks the sessions of each context in order. A continued session starts
  // where the one before ended, plus the headers that the emptied cell took,
  // which lie between none and all of the headers it never sent. After a
  // restart that share cannot be seen, so it only bounds the discards.
  function automatic void check_index_chain(int dev, int tc);
    int     c;
    longint anchor;
    longint sent_since;
    longint unsent_since;
    c            = seg_model::context_of(DEV_W'(dev), TC_W'(tc));
    anchor       = 0;
    sent_since   = 0;
    unsent_since = 0;
    for (int g = 0; g <= gen[dev]; g++) begin
      int     key;
      longint sk;
      key = session_key(dev, g);
      sk  = start_key(key, c);
      if (starts_at_zero(key)) begin
        unknown     += unsent_since;
        anchor       = 0;
        sent_since   = 0;
        unsent_since = 0;
      end else if (start_of.exists(sk)) begin
        if (start_of[sk] < anchor + sent_since || start_of[sk] > anchor + sent_since + unsent_since)
          fail($sformatf("device %0d class %0d generation %0d starts at packet index %0d, expected %0d to %0d", dev, tc,
                         g, start_of[sk], anchor + sent_since, anchor + sent_since + unsent_since));
        skipped     += start_of[sk] - anchor - sent_since;
        anchor       = start_of[sk];
        sent_since   = 0;
        unsent_since = 0;
      end
      if (sessions.exists(key)) begin
        sent_since   += longint'(sessions[key].hdr_passed[c]);
        unsent_since += longint'(sessions[key].hdr_at[c].size());
      end
    end
    unknown += unsent_since;
  endfunction

  function automatic void final_checks();
    foreach (sessions[key]) begin
      int dev;
      int generation;
      dev        = key / 4096;
      generation = key % 4096;
      if (generation == gen[dev]) begin
        if (sessions[key].pending_bytes() != 0)
          fail($sformatf("device %0d: %0d bytes of the current session not sent", dev,
                         sessions[key].pending_bytes()));
      end else begin
        for (int c = 0; c < MODEL_CTXS; c++) unsent += longint'(sessions[key].hdr_at[c].size());
      end
    end
    for (int dev = FIRST; dev < FIRST + COUNT; dev++)
      for (int tc = 0; tc < CLASSES; tc++) check_index_chain(dev, tc);
    cells_checked = 0;
    foreach (sessions[key]) cells_checked += sessions[key].cells;
    if (discarded + skipped > unsent || discarded + skipped + unknown < unsent)
      fail($sformatf("%0d packets counted as discarded and %0d skipped in the index, %0d headers of old sessions never sent (%0d of them after a restart)",
                     discarded, skipped, unsent, unknown));

    // Every unit back once the stream is drained
    for (int p = 0; p < POOLS; p++) begin
      if (spent[p] + returned[p] != reserved[p])
        fail($sformatf("pool %0d: %0d units reserved, %0d spent on cells and %0d returned", p, reserved[p],
                       spent[p], returned[p]));
    end
    $display("INFO %s: %0d resets (%0d kept, %0d with beats of the device queued), %0d packets discarded, %0d skipped in the index, %0d unsent headers, %0d sessions",
             test_name, resets, resets_kept, resets_hit, discarded, skipped, unsent, sessions.size());
    $display("INFO %s: %0d pool units reserved, %0d spent on cells, %0d returned in %0d returns", test_name,
             reserved.sum(), spent.sum(), returned.sum(), returns);
    if (returns == 0) fail("weak stimulus: no pool units returned");
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Traffic to three devices with resets at random times, some while the
  // output is held, some two at once or in consecutive cycles
  task automatic test_discard(int rounds);
    for (int r = 0; r < rounds && errors == 0; r++) begin
      int pick;
      int dev;
      int tc;
      while (beat_q.size() > 400) @(posedge clk);
      overhead = ($urandom_range(1) == 0) ? 0 : $urandom_range(255);

      // A third of the bursts follow one of the same context
      for (int k = 0; k < 6; k++) begin
        if (k == 0 || $urandom_range(2) != 0) begin
          dev = FIRST + $urandom_range(COUNT - 1);
          tc  = $urandom_range(CLASSES - 1);
        end
        add_burst(dev, tc, $urandom_range(8, 1));
      end

      ready_pct = ($urandom_range(3) == 0) ? 10 : 90;
      run_cycles($urandom_range(120, 5));
      pick = $urandom_range(9);
      if (pick < 6) begin
        peer_reset(FIRST + $urandom_range(COUNT - 1));
      end else if (pick < 8) begin
        dev = FIRST + $urandom_range(COUNT - 1);
        peer_reset(dev);
        run_cycles($urandom_range(2));
        peer_reset(dev);
      end else begin
        peer_reset(FIRST);
        peer_reset(FIRST + 1);
      end
      run_cycles($urandom_range(60));
    end
    drain();
    final_checks();
  endtask

  // Small packets of one context back to back, so the open cell holds
  // whole packets when the device resets
  task automatic test_open_cell(int rounds);
    for (int r = 0; r < rounds && errors == 0; r++) begin
      while (beat_q.size() > 200) @(posedge clk);
      overhead = ($urandom_range(1) == 0) ? 0 : $urandom_range(255);
      for (int k = 0; k < 4; k++) begin
        int tc;
        int pool;
        tc   = $urandom_range(1);
        pool = burst_pool(FIRST);
        for (int p = 0; p < 12; p++) begin
          int length;
          length = $urandom_range(20, 1);
          for (int b = 0; b < 1; b++) begin
            seg_beat_t x;
            x           = '0;
            x.data      = {BEAT_W / 32{$urandom()}};
            x.bytes     = BEAT_CNT_W'(length);
            x.sop       = 1'b1;
            x.eop       = 1'b1;
            x.burst_end = (p == 11);
            x.dst_dev   = DEV_W'(FIRST);
            x.tc        = TC_W'(tc);
            x.length    = LEN_W'(length);
            x.gen       = VOQ_GEN_W'(gen[FIRST]);
            x.pool      = POOL_W'(pool);
            x.cells     = PKT_CELLS_W'(packet_cells(length));
            beat_q.push_back(x);
            session_q.push_back(gen[FIRST]);
          end
        end
        if ($urandom_range(1) == 0) add_burst(FIRST + 1, 0, 2);
      end
      ready_pct = 90;
      begin
        int left;
        left = $urandom_range(40);
        while (beat_q.size() > left) @(posedge clk);
      end
      run_cycles($urandom_range(3));
      peer_reset(FIRST);
      run_cycles($urandom_range(40));
    end
    drain();
    final_checks();
    if (discarded < resets || skipped == 0 || cells_checked == 0)
      fail($sformatf("weak stimulus: %0d packets discarded and %0d skipped in the index at %0d resets", discarded,
                     skipped, resets));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "discard";
    cfg         = '0;
    cfg.dev_id  = OWN_DEV;
    epoch       = '0;
    beat_valid  = 1'b0;
    beat        = '0;
    out_ready  = 1'b1;
    reset_valid = 1'b0;
    reset_dev   = '0;
    reset_restart = 1'b0;
    foreach (gen[d]) gen[d] = 0;
    foreach (dev_pool[d]) dev_pool[d] = 1 + d % (POOLS - 1);
    foreach (reserved[p]) begin
      reserved[p] = 0;
      spent[p]    = 0;
      returned[p] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    case (test_name)
      "discard":   test_discard(300);
      "open_cell": test_open_cell(200);
      default:     fail("unknown test");
    endcase
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule

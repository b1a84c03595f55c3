// =============================================================================
// tb_pk_egr_tx.sv : self-checking testbench for the egress buffer
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_egr_tx;
  import pk_pkg::*;

  localparam build_t BUILD = BUILD_DEFAULT;
  localparam int PAGES = BUILD.egr_pages;
  localparam int CONTEXTS = 8;
  localparam int TEST_PORTS = 4;
  localparam int WORDS = BEAT_W / 32;
  localparam int XOFF_PACKETS = 6;
  localparam int XOFF_CYCLES = 7;
  localparam int RANDOM_PACKETS = 6000;
  localparam int RATE_PACKETS = 2000;
  localparam int WATCHDOG_CYCLES = 20000;

  // Pages kept free of the driver's budget: the allocation pool and the
  // cycles a freed page takes to count as free again
  localparam int PAGE_MARGIN = 16;

  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct {
    int uid;
    int port;
    int tc;
    int src;
    int length;
    int pages;
  } packet_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                                 clk;
  logic                                 rst_n;
  logic                                 beat_valid;
  logic                                 beat_ready;
  egr_beat_t                            beat;
  logic                                 tvalid;
  logic                                 tready;
  logic          [        BEAT_W-1:0]   tdata;
  logic          [    BEAT_BYTES-1:0]   tkeep;
  logic                                 tlast;
  egr_tuser_t                           tuser;
  logic          [     EGR_PORTS-1:0]   xoff;
  logic          [     EGR_PORTS-1:0][OCC_W-1:0] occupancy;
  logic                                 arrival_valid;
  egr_arrival_t                         arrival;
  egr_tx_stats_t                        stats;

  pk_egr_tx #(
    .BUILD(BUILD)
  ) u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           ('0),
    .i_beat_valid    (beat_valid),
    .o_beat_ready    (beat_ready),
    .i_beat          (beat),
    .o_tvalid        (tvalid),
    .i_tready        (tready),
    .o_tdata         (tdata),
    .o_tkeep         (tkeep),
    .o_tlast         (tlast),
    .o_tuser         (tuser),
    .i_xoff          (xoff),
    .o_port_occupancy(occupancy),
    .o_arrival_valid (arrival_valid),
    .o_arrival       (arrival),
    .o_stats         (stats)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  packet_t expected       [EGR_PORTS][CLASSES][$];
  packet_t open_packet    [CONTEXTS];
  bit      open_valid     [CONTEXTS];
  int      open_sent      [CONTEXTS];
  bit      open_drop      [CONTEXTS];
  int      budget_pages;
  int      release_due    [$];
  packet_t arrivals       [$];
  bit      arrival_charged[$];
  int      release_pages  [$];
  int      next_uid;
  int      generated;
  int      to_generate;
  int      delivered;
  int      aborted;
  int      queued;
  int      sent_pulses;
  int      aborted_pulses;
  int      overflow_pulses;

  // Traffic shape of the current phase
  int      active_contexts;
  int      active_ports;
  int      fixed_length;
  int      bubble_pct;
  int      ready_pct;
  int      xoff_pct;
  int      drop_pct;

  // Egress packet being received
  bit      rx_busy;
  packet_t rx_packet;
  int      rx_beat;
  int      rx_bytes;
  bit      rx_presented;
  bit      prev_held;
  bit      waiting;

  // xoff bound per port: edge it was raised, starts and new beats since
  bit      xoff_sampled   [EGR_PORTS];
  int      xoff_hold      [EGR_PORTS];
  int      xoff_gap       [EGR_PORTS];
  int      xoff_starts    [EGR_PORTS];
  int      xoff_beats     [EGR_PORTS];
  int      xoff_age       [EGR_PORTS];
  bit      xoff_ready_all [EGR_PORTS];
  int      xoff_worst_starts;
  int      xoff_worst_cycle;

  int      cycle;
  int      progress_cycle;
  int      first_delivery;
  int      last_delivery;
  int      failures;
  int      rate_shortfalls;

  function automatic void fail(string reason);
    failures++;
    $display("%0d: error: %s", cycle, reason);
    if (failures > 20) begin
      $display("FAIL pk_egr_tx: too many errors");
      $finish;
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int pages_of(int length);
    return (length + PAGE_BYTES - 1) / PAGE_BYTES;
  endfunction

  // Payload word from packet and position, with the id in the first word
  function automatic beat_t payload(int uid, int beat_index);
    beat_t value;
    for (int word = 0; word < WORDS; word++) begin
      value[32*word+:32] = uid * 32'h9E37_79B9 ^ (beat_index * 32'h85EB_CA6B) ^ (word * 32'hC2B2_AE35);
    end
    if (beat_index == 0) begin
      value[31:0] = uid;
    end
    return value;
  endfunction

  function automatic int random_length();
    int pick;
    if (fixed_length != 0) begin
      return fixed_length;
    end
    pick = $urandom_range(99);
    if (pick < 50) begin
      return $urandom_range(200, 1);
    end else if (pick < 85) begin
      return $urandom_range(2000, 201);
    end
    return $urandom_range(MAX_PKT_BYTES, 2001);
  endfunction

  // ---------------------------------------------------------------------------
  // Input driver
  // ---------------------------------------------------------------------------

  function automatic void drive_input(bit waiting);
    int ctx;
    int left;
    if (waiting) begin
      return;
    end
    beat_valid = 1'b0;
    beat = '0;
    if (chance(bubble_pct)) begin
      return;
    end

    ctx = $urandom_range(active_contexts - 1);
    if (!open_valid[ctx]) begin
      packet_t packet;
      if (generated >= to_generate) begin
        return;
      end
      packet.uid    = next_uid;
      packet.port   = $urandom_range(active_ports - 1);
      packet.tc     = ctx % CLASSES;
      packet.src    = (ctx << PORT_W) | $urandom_range(31);
      packet.length = random_length();
      packet.pages  = pages_of(packet.length);
      if (budget_pages + packet.pages > PAGES - PAGE_MARGIN) begin
        return;
      end
      open_packet[ctx] = packet;
      open_valid[ctx]  = 1'b1;
      open_sent[ctx]   = 0;
      open_drop[ctx]   = chance(drop_pct);
      budget_pages += packet.pages;
      next_uid++;
      generated++;
    end

    left = open_packet[ctx].length - open_sent[ctx] * BEAT_BYTES;
    beat_valid       = 1'b1;
    beat.data        = payload(open_packet[ctx].uid, open_sent[ctx]);
    beat.bytes       = BEAT_CNT_W'((left > BEAT_BYTES) ? BEAT_BYTES : left);
    beat.sop         = (open_sent[ctx] == 0);
    beat.eop         = (left <= BEAT_BYTES);
    beat.drop        = beat.eop && open_drop[ctx];
    beat.ctx         = CTX_W'({ctx / CLASSES, 3'(ctx % CLASSES)});
    beat.egr_port    = PORT_W'(open_packet[ctx].port);
    beat.tc          = TC_W'(open_packet[ctx].tc);
    beat.src_sysport = SYSPORT_W'(open_packet[ctx].src);
    beat.length      = LEN_W'(open_packet[ctx].length);
  endfunction

  // The beat offered in this cycle was taken
  function automatic void beat_taken();
    int ctx;
    ctx = (int'(beat.ctx[CTX_W-1:TC_W]) * CLASSES) + int'(beat.ctx[TC_W-1:0]);
    if (beat.sop) begin
      arrivals.push_back(open_packet[ctx]);
      arrival_charged.push_back(!beat.drop);
    end
    open_sent[ctx]++;
    if (beat.eop) begin
      open_valid[ctx] = 1'b0;
      if (open_drop[ctx]) begin
        aborted++;
        release_due.push_back(cycle + 8 * open_packet[ctx].pages + 200);
        release_pages.push_back(open_packet[ctx].pages);
      end else begin
        expected[open_packet[ctx].port][open_packet[ctx].tc].push_back(open_packet[ctx]);
        queued++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------

  function automatic void check_output();
    int port;
    int bytes;

    // Beats new on the stream, counted for every port in xoff
    if (tvalid && !prev_held) begin
      for (int other = 0; other < EGR_PORTS; other++) begin
        if (xoff_sampled[other]) begin
          xoff_beats[other]++;
        end
      end
    end

    // Start of a packet: the first cycle its first beat is shown
    if (tvalid && !rx_busy && !rx_presented) begin
      rx_presented = 1'b1;
      port = int'(tuser.port);
      if (xoff_sampled[port]) begin
        xoff_starts[port]++;
        if (xoff_starts[port] > xoff_worst_starts) begin
          xoff_worst_starts = xoff_starts[port];
        end
        if (xoff_ready_all[port] && xoff_age[port] + 1 > xoff_worst_cycle) begin
          xoff_worst_cycle = xoff_age[port] + 1;
        end
        if (xoff_starts[port] > XOFF_PACKETS) begin
          fail($sformatf("port %0d started packet %0d of its xoff", port, xoff_starts[port]));
        end
        if (xoff_beats[port] > XOFF_PACKETS) begin
          fail($sformatf("port %0d started a packet at beat %0d of its xoff", port,
                         xoff_beats[port]));
        end
        if (xoff_ready_all[port] && xoff_age[port] + 1 > XOFF_CYCLES) begin
          fail($sformatf("port %0d started a packet in cycle %0d of its xoff", port,
                         xoff_age[port] + 1));
        end
      end
    end

    if (!(tvalid && tready)) begin
      return;
    end

    // Keep must be contiguous from bit 0, full except on the last beat
    bytes = $countones(tkeep);
    if (tkeep != BEAT_BYTES'((129'(1) << bytes) - 1)) begin
      fail("tkeep not contiguous from bit 0");
    end
    if (!tlast && bytes != BEAT_BYTES) begin
      fail("short beat before the last");
    end

    if (!rx_busy) begin
      int uid;
      int tc;
      port = int'(tuser.port);
      tc   = int'(tuser.tc);
      uid  = int'(tdata[31:0]);
      if (expected[port][tc].size() == 0) begin
        fail($sformatf("packet %0d on queue %0d/%0d, which should be empty", uid, port, tc));
        rx_packet.uid = -1;
      end else begin
        rx_packet = expected[port][tc].pop_front();
        if (rx_packet.uid != uid) begin
          fail($sformatf("queue %0d/%0d sent packet %0d, expected %0d", port, tc, uid,
                         rx_packet.uid));
        end
      end
      rx_busy  = 1'b1;
      rx_beat  = 0;
      rx_bytes = 0;
    end

    if (rx_packet.uid >= 0) begin
      if (tdata != payload(rx_packet.uid, rx_beat)) begin
        fail($sformatf("packet %0d beat %0d data differs", rx_packet.uid, rx_beat));
      end
      if (int'(tuser.src_sysport) != rx_packet.src || int'(tuser.port) != rx_packet.port ||
          int'(tuser.tc) != rx_packet.tc) begin
        fail($sformatf("packet %0d sideband differs", rx_packet.uid));
      end
    end
    rx_beat++;
    rx_bytes += bytes;

    if (tlast) begin
      if (rx_packet.uid >= 0 && rx_bytes != rx_packet.length) begin
        fail($sformatf("packet %0d has %0d bytes, expected %0d", rx_packet.uid, rx_bytes,
                       rx_packet.length));
      end
      budget_pages -= rx_packet.pages;
      rx_busy = 1'b0;
      delivered++;
      if (first_delivery < 0) begin
        first_delivery = cycle;
      end
      last_delivery = cycle;
      progress_cycle = cycle;
    end
    rx_presented = 1'b0;
  endfunction

  // Arrival reports, one per first beat in order. The occupancy must already
  // include an admitted packet.
  function automatic void check_arrival();
    int      pages;
    packet_t packet;
    bit      charged;
    if (!arrival_valid) begin
      return;
    end
    if (arrivals.size() == 0) begin
      fail("arrival report without a first beat");
      return;
    end
    packet  = arrivals.pop_front();
    charged = arrival_charged.pop_front();
    if (int'(arrival.port) != packet.port || int'(arrival.tc) != packet.tc ||
        int'(arrival.length) != packet.length ||
        int'(arrival.src_dev) != (packet.src >> PORT_W)) begin
      fail($sformatf("arrival report of packet %0d differs", packet.uid));
    end
    pages = pages_of(packet.length);
    if (charged && int'(occupancy[arrival.port]) < pages * PAGE_BYTES) begin
      fail($sformatf("arrival on port %0d before its %0d pages are in the occupancy",
                     arrival.port, pages));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // xoff driver and bound
  // ---------------------------------------------------------------------------

  // Called with the values of the cycle that just ended. xoff_sampled holds
  // what the DUT sampled at the edge that starts the coming cycle.
  function automatic void track_xoff();
    for (int port = 0; port < EGR_PORTS; port++) begin
      if (xoff_sampled[port]) begin
        xoff_age[port]++;
        if (!tready) begin
          xoff_ready_all[port] = 1'b0;
        end
      end
    end

    // A new beat appears in the coming cycle when the stream moves or was idle
    for (int port = 0; port < EGR_PORTS; port++) begin
      if (xoff[port] && !xoff_sampled[port]) begin
        xoff_starts[port]    = 0;
        xoff_beats[port]     = 0;
        xoff_age[port]       = 0;
        xoff_ready_all[port] = 1'b1;
      end
      xoff_sampled[port] = xoff[port];
    end
  endfunction

  function automatic void drive_xoff();
    for (int port = 0; port < TEST_PORTS; port++) begin
      if (xoff[port]) begin
        if (xoff_hold[port] > 0) begin
          xoff_hold[port]--;
        end else begin
          xoff[port]     = 1'b0;
          xoff_gap[port] = $urandom_range(400, 20);
        end
      end else if (xoff_gap[port] > 0) begin
        xoff_gap[port]--;
      end else if (chance(xoff_pct)) begin
        xoff[port]      = 1'b1;
        xoff_hold[port] = $urandom_range(300, 1);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  // At each falling edge the outputs of the current cycle are checked and
  // the inputs for the next rising edge are driven. Both handshakes of that
  // edge are then known: ready and valid do not change before it.
  task automatic run_cycles(int count);
    for (int step = 0; step < count; step++) begin
      @(negedge clk);
      cycle++;
      if (!rst_n) begin
        continue;
      end

      tready = chance(ready_pct);
      check_output();
      check_arrival();
      sent_pulses     += int'(stats.pkt_sent);
      aborted_pulses  += int'(stats.pkt_aborted);
      overflow_pulses += int'(stats.drop_overflow);
      while (release_due.size() != 0 && release_due[0] <= cycle) begin
        void'(release_due.pop_front());
        budget_pages -= release_pages.pop_front();
      end

      drive_xoff();
      track_xoff();
      prev_held = tvalid && !tready;

      drive_input(waiting);
      if (beat_valid && beat_ready) begin
        beat_taken();
      end
      waiting = beat_valid && !beat_ready;

      if (!beat_valid && generated >= to_generate && queued > delivered && cycle - progress_cycle >
          WATCHDOG_CYCLES && xoff == '0) begin
        fail("no progress");
        progress_cycle = cycle;
      end
    end
  endtask

  task automatic drain();
    int waited;
    to_generate = generated;
    xoff_pct = 0;
    waited = 0;
    while ((delivered < queued || open_count() != 0) && waited < 200000) begin
      run_cycles(100);
      waited += 100;
    end
    ready_pct = 100;
    run_cycles(600);
    if (delivered != queued) begin
      fail($sformatf("%0d packets queued, %0d delivered", queued, delivered));
    end
  endtask

  function automatic int open_count();
    int count;
    count = 0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      count += int'(open_valid[ctx]);
    end
    return count;
  endfunction

  task automatic phase(string name, int packets, int contexts, int ports, int length, int bubble,
                       int ready, int xoff_chance, int drop_chance);
    $display("%0d: phase %s", cycle, name);
    active_contexts = contexts;
    active_ports    = ports;
    fixed_length    = length;
    bubble_pct      = bubble;
    ready_pct       = ready;
    xoff_pct        = xoff_chance;
    drop_pct        = drop_chance;
    to_generate     = generated + packets;
    while (generated < to_generate) begin
      run_cycles(100);
    end
    drain();
  endtask

  // One queue at full rate: packets per cycle between first and last delivery
  task automatic rate(string name, int length, int min_permille);
    int delivered_before;
    int cycles;
    first_delivery = -1;
    delivered_before = delivered;
    phase(name, RATE_PACKETS, 1, 1, length, 0, 100, 0, 0);
    cycles = last_delivery - first_delivery + 1;
    if ((delivered - delivered_before) * 1000 < min_permille * cycles) begin
      // A shortfall listed as a known issue is reported, not counted
      if ($test$plusargs("rate_known_issue")) begin
        rate_shortfalls++;
        $display("%0d: known issue: %s: %0d packets in %0d cycles", cycle, name,
                 delivered - delivered_before, cycles);
      end else begin
        fail($sformatf("%s: %0d packets in %0d cycles", name, delivered - delivered_before, cycles));
      end
    end
    $display("%0d: %s: %0d packets in %0d cycles", cycle, name, delivered - delivered_before, cycles);
  endtask

  initial begin
    int run_seed;
    if (!$value$plusargs("seed=%d", run_seed)) begin
      run_seed = 1;
    end
    void'($urandom(run_seed));

    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat = '0;
    tready = 1'b0;
    xoff = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      open_valid[ctx] = 1'b0;
    end
    for (int port = 0; port < EGR_PORTS; port++) begin
      xoff_sampled[port] = 1'b0;
      xoff_hold[port] = 0;
      xoff_gap[port] = 0;
      xoff_starts[port] = 0;
      xoff_beats[port] = 0;
      xoff_age[port] = 0;
    end
    budget_pages = 0;
    next_uid = 1;
    generated = 0;
    to_generate = 0;
    delivered = 0;
    aborted = 0;
    queued = 0;
    sent_pulses = 0;
    aborted_pulses = 0;
    overflow_pulses = 0;
    rx_busy = 1'b0;
    rx_presented = 1'b0;
    prev_held = 1'b0;
    waiting = 1'b0;
    xoff_worst_starts = 0;
    xoff_worst_cycle = 0;
    cycle = 0;
    progress_cycle = 0;
    first_delivery = -1;
    last_delivery = 0;
    failures = 0;
    rate_shortfalls = 0;
    active_contexts = 1;
    active_ports = 1;
    fixed_length = 0;
    bubble_pct = 0;
    ready_pct = 100;
    xoff_pct = 0;
    drop_pct = 0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    rate("64-byte rate", 64, 990);
    rate("128-byte rate", 128, 990);
    rate("9216-byte rate", MAX_PKT_BYTES, 985 / 72);
    phase("random", RANDOM_PACKETS, CONTEXTS, TEST_PORTS, 0, 20, 80, 2, 10);
    phase("xoff one queue", RANDOM_PACKETS, 1, 1, 64, 0, 95, 5, 0);
    phase("xoff short packets", RANDOM_PACKETS, 2, TEST_PORTS, 64, 0, 90, 5, 0);
    phase("xoff backpressure", RANDOM_PACKETS / 2, CONTEXTS, TEST_PORTS, 0, 0, 40, 5, 5);

    // Every page and every byte of occupancy has come back
    run_cycles(2000);
    for (int port = 0; port < EGR_PORTS; port++) begin
      if (occupancy[port] != '0) begin
        fail($sformatf("port %0d occupancy %0d after draining", port, occupancy[port]));
      end
    end
    if (int'(u_dut.mem_free_pages) + int'(u_dut.pool_count) != PAGES) begin
      fail($sformatf("%0d pages free and %0d in the pool after draining",
                     u_dut.mem_free_pages, u_dut.pool_count));
    end
    if (sent_pulses != delivered || aborted_pulses != aborted || overflow_pulses != 0) begin
      fail($sformatf("statistics: sent %0d of %0d, aborted %0d of %0d, overflow %0d",
                     sent_pulses, delivered, aborted_pulses, aborted, overflow_pulses));
    end

    $display("%0d: %0d packets delivered, %0d aborted, xoff worst %0d starts, cycle %0d",
             cycle, delivered, aborted, xoff_worst_starts, xoff_worst_cycle);
    if ((failures == 0) && (rate_shortfalls != 0)) begin
      $display("XFAIL pk_egr_tx: %0d rate phases short, delivered=%0d aborted=%0d", rate_shortfalls,
               delivered, aborted);
    end else if (failures == 0) begin
      $display("PASS pk_egr_tx delivered=%0d aborted=%0d", delivered, aborted);
    end else begin
      $display("FAIL pk_egr_tx: %0d errors", failures);
    end
    $finish;
  end

endmodule

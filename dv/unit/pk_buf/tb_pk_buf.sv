// =============================================================================
// tb_pk_buf.sv : self-checking testbench for the ingress buffer
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_buf #(
  parameter int FULL = 0
);

  import pk_pkg::*;

  localparam build_t BUILD = make_build(TOPO_FABRIC, (FULL != 0) ? PROFILE_FULL : PROFILE_REDUCED);
  localparam int VOQS = int'(BUILD.voqs);
  localparam int PAGES = int'(BUILD.buf_pages);
  localparam int DESCS = int'(BUILD.descriptors);
  localparam int WORDS = BEAT_W / 32;
  localparam int OVERHEAD = 20;
  localparam int WATCHDOG_CYCLES = 4000;

  // Bursts end when the list looks empty to the engine. An enqueue is seen
  // within this many cycles of its handshake.
  localparam int ENQ_VISIBLE_CYCLES = 8;

  typedef logic [BEAT_W-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Model objects
  // ---------------------------------------------------------------------------

  // One packet and its page chain, shared by its replicas
  class packet_c;
    int    id;
    int    length;
    int    src_port;
    bit    mc;
    bit    aborted;
    int    replicas;
    int    voqs[$];
    int    pages;
    int    first_page;
    int    released;
    beat_t beats[$];
  endclass

  // One descriptor in a VOQ list
  class entry_c;
    packet_c pkt;
    int      voq;
    int      enq_cycle;
    bit      claimed;
    bit      flushed;
    bit      delivered;
    bit      released;
    bit      end_expected_known;
    bit      end_expected;
    bit      end_seen_known;
    bit      end_seen;
    bit      gen_expected_known;
    int      gen_expected;
    bit      gen_seen_known;
    int      gen_seen;
    int      pool;
    int      cells;
  endclass

  // One burst handed to the engine
  class burst_c;
    int voq;
    int balance;
    bit right = 1'b1;
    bit flush;
    int gen;
    int accept_cycle;
    int pool;
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                    clk;
  logic                    rst_n;
  regs_cfg_t               cfg;
  logic                    wr_valid;
  logic                    wr_ready;
  buf_wr_t                 wr;
  logic                    wr_done_valid;
  buf_wr_done_t            wr_done;
  logic         [PAGE_W:0] free_pages;
  logic         [DESC_W:0] free_descs;
  logic                    page_rel_valid;
  page_rel_t               page_rel;
  logic                    desc_valid;
  logic                    desc_ready;
  desc_enq_t               desc;
  logic                    burst_valid;
  logic                    burst_ready;
  burst_t                  burst;
  logic                    rpt_valid;
  burst_rpt_t              rpt;
  logic                    seg_valid;
  logic                    seg_ready;
  seg_beat_t               seg;
  logic                    peer_reset_valid;
  logic         [DEV_W-1:0] peer_reset_dev;
  buf_stats_t              stats;

  // Pools, placed and returned by the testbench as pk_ftx and pk_seg do
  localparam int POOLS = int'(cell_pools(BUILD));

  // Link pool bursts: cells a burst may reserve past its first packet, and
  // the room a burst needs to start
  localparam int LINK_BURST_CELLS = 22;
  localparam int OPEN_CELLS       = PKT_CELLS_MAX;

  logic [BUILD.devices-1:0][POOL_W-1:0] dev_pool;
  logic [    MAX_POOLS-1:0]             pool_live;
  logic [    MAX_POOLS-1:0][       1:0] pool_free;
  logic                                 pool_ret_valid;
  pool_ret_t                            pool_ret;
  logic [    MAX_POOLS-1:0]             pool_open;
  logic [    MAX_POOLS-1:0]             pool_idle;
  logic [    MAX_POOLS-1:0][POOL_ROOM_W-1:0] pool_room;
  logic [    MAX_POOLS-1:0]             pool_owner_valid;
  logic [    MAX_POOLS-1:0][     DEV_W-1:0] pool_owner;
  logic                                 pool_take;
  logic                                 pool_ended;
  logic [                 DEV_W-1:0]    pool_dev;

  // Pops and bursts that their pool ended, seen inside the engine
  assign pool_take  = u_dut.u_deq.take;
  assign pool_ended = u_dut.u_deq.ended_short;
  assign pool_dev   = u_dut.u_deq.act_info_r.dst_dev;

  pk_buf #(
    .BUILD(BUILD)
  ) u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg),
    .i_wr_valid      (wr_valid),
    .o_wr_ready      (wr_ready),
    .i_wr            (wr),
    .o_wr_done_valid (wr_done_valid),
    .o_wr_done       (wr_done),
    .o_free_pages    (free_pages),
    .o_free_descs    (free_descs),
    .o_page_rel_valid(page_rel_valid),
    .o_page_rel      (page_rel),
    .i_desc_valid    (desc_valid),
    .o_desc_ready    (desc_ready),
    .i_desc          (desc),
    .i_burst_valid   (burst_valid),
    .o_burst_ready   (burst_ready),
    .i_burst         (burst),
    .o_rpt_valid     (rpt_valid),
    .o_rpt           (rpt),
    .o_seg_valid     (seg_valid),
    .i_seg_ready     (seg_ready),
    .o_seg           (seg),
    .i_peer_reset_valid(peer_reset_valid),
    .i_peer_reset_dev  (peer_reset_dev),
    .i_dev_pool      (dev_pool),
    .i_pool_live     (pool_live),
    .i_pool_free     (pool_free),
    .i_pool_ret_valid(pool_ret_valid),
    .i_pool_ret      (pool_ret),
    .o_pool_open     (pool_open),
    .o_pool_idle     (pool_idle),
    .o_pool_room     (pool_room),
    .o_pool_owner_valid(pool_owner_valid),
    .o_pool_owner    (pool_owner),
    .o_stats         (stats)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  entry_c  lists             [VOQS] [$];
  int      claim_index       [VOQS];
  int      out_index         [VOQS];
  int      rel_index         [VOQS];
  packet_c writing           [   $];
  packet_c awaiting_done     [   $];
  entry_c  desc_queue        [   $];
  burst_c  burst_queue       [   $];
  burst_c  bursts_sent       [   $];
  packet_c all_packets       [   $];

  int      cycle;
  int      progress_cycle;
  int      failures;
  string   first_failure;
  int      next_packet_id;

  bit      reset_request;

  // Pool model: units that the packets out of the buffer still hold, to be
  // returned one or two per cycle or all at once, the refusals seen per
  // device, and the stall of the returns per pool
  int      pool_owed         [MAX_POOLS];
  int      pool_bulk         [       $];
  int      bulk_pool         [       $];
  int      refusals          [MAX_DEVICES];
  int      refusals_total;
  int      takes_dev         [MAX_DEVICES];
  int      ends_dev          [MAX_DEVICES];
  int      takes_total;
  int      ret_stall_pct     [MAX_POOLS];
  int      ret_every         [MAX_POOLS];
  int      early_ends;
  int      unfit_ends;
  int      delivered_reset;
  burst_rpt_t last_report;
  int      reports_seen;

  // Peer resets: the generation of each device and the cycle of each of its
  // resets, the reset with index g ending generation g
  int      gen_model         [MAX_DEVICES];
  int      pulse_cycles      [MAX_DEVICES] [$];
  int      pulse_pct;
  int      pulse_devices;
  int      pulse_request;
  int      pulses_sent;
  int      stale_bursts;
  int      cut_bursts;

  // Handshakes completing at the coming edge
  bit      wr_taken;
  bit      desc_taken;
  bit      burst_taken;

  // Writer
  packet_c wr_packet;
  int      wr_beat_index;
  bit      wr_presenting;

  // Output checker
  entry_c  out_entry;
  int      out_beat_index;

  // Stimulus controls
  bit      gen_packets;
  bit      gen_bursts;
  int      max_outstanding;
  int      wr_gap_pct;
  int      desc_gap_pct;
  int      burst_gap_pct;
  int      seg_stall_pct;
  int      mc_pct;
  int      abort_pct;
  int      flush_pct;
  int      small_pct;
  int      voq_span;
  int      fixed_length;
  bit      race_balance;

  // Counters
  int      beats_seen;
  int      packets_written;
  int      packets_enqueued;
  int      descs_enqueued;
  int      packets_delivered;
  int      descs_flushed;
  int      rels_seen;
  int      stats_dequeued;
  int      stats_flushed;
  int      bursts_done;
  int      aborts_seen;
  int      mc_chains;

  // Rate measurement
  int      first_beat_cycle;
  int      last_beat_cycle;
  int      measured_beats;

  function automatic void fail(string reason);
    if (failures == 0) begin
      first_failure = reason;
    end
    failures++;
    if (failures <= 20) begin
      $display("%0d: error: %s", cycle, reason);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < WORDS; word++) begin
      value[32*word+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int beats_of(int length);
    return (length + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int pages_of(int length);
    return (length + PAGE_BYTES - 1) / PAGE_BYTES;
  endfunction

  // The burst carries the VOQ port in its destination fields, so every
  // output beat names its VOQ.
  function automatic int beat_voq(seg_beat_t beat);
    return (int'(beat.dst_dev) * 32 + int'(beat.dst_port)) * CLASSES + int'(beat.tc);
  endfunction

  function automatic int voq_dev(int voq);
    return voq / (32 * CLASSES);
  endfunction

  function automatic int cells_of(int length);
    return (length + OVERHEAD + PKT_HDR_BYTES + CELL_MAX_PAYLOAD - 1) / CELL_MAX_PAYLOAD;
  endfunction

  function automatic bit is_link_pool(int pool);
    return pool > int'(BUILD.groups) && pool < POOLS;
  endfunction

  function automatic int backlog(int voq);
    return lists[voq].size() - claim_index[voq];
  endfunction

  function automatic void reset_model();
    for (int p = 0; p < MAX_POOLS; p++) pool_owed[p] = 0;
    pool_bulk.delete();
    bulk_pool.delete();
    for (int dev = 0; dev < MAX_DEVICES; dev++) begin
      refusals[dev]  = 0;
      takes_dev[dev] = 0;
      ends_dev[dev]  = 0;
    end
    takes_total     = 0;
    delivered_reset = packets_delivered;
    pool_free       = '0;
    pool_ret_valid  = 1'b0;
    for (int voq = 0; voq < VOQS; voq++) begin
      lists[voq].delete();
      claim_index[voq] = 0;
      out_index[voq]   = 0;
      rel_index[voq]   = 0;
    end
    writing.delete();
    awaiting_done.delete();
    desc_queue.delete();
    burst_queue.delete();
    bursts_sent.delete();
    all_packets.delete();
    wr_packet      = null;
    wr_presenting  = 1'b0;
    wr_beat_index  = 0;
    out_entry      = null;
    out_beat_index = 0;
    wr_valid       = 1'b0;
    desc_valid     = 1'b0;
    burst_valid    = 1'b0;
    wr_taken       = 1'b0;
    desc_taken     = 1'b0;
    burst_taken    = 1'b0;
    rels_seen      = 0;
    stats_dequeued = 0;
    stats_flushed  = 0;
    descs_flushed  = 0;
    for (int dev = 0; dev < MAX_DEVICES; dev++) begin
      gen_model[dev] = 0;
      pulse_cycles[dev].delete();
    end
    peer_reset_valid = 1'b0;
    pulse_request    = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet generation
  // ---------------------------------------------------------------------------

  function automatic int random_length();
    if (fixed_length > 0) begin
      return fixed_length;
    end
    if (chance(small_pct)) begin
      return race_balance ? $urandom_range(BEAT_BYTES, 1) : $urandom_range(300, 1);
    end
    if (chance(10)) begin
      return MAX_PKT_BYTES - int'($urandom_range(3));
    end
    return $urandom_range(MAX_PKT_BYTES, 1);
  endfunction

  function automatic packet_c new_packet();
    packet_c pkt;
    int      nbeats;
    pkt          = new();
    pkt.id       = next_packet_id++;
    pkt.length   = random_length();
    pkt.src_port = $urandom_range(EGR_PORTS - 1);
    pkt.mc       = chance(mc_pct);
    pkt.aborted  = chance(abort_pct);
    pkt.replicas = pkt.mc ? $urandom_range(4, 1) : 1;
    while (pkt.voqs.size() < pkt.replicas) begin
      int voq;
      bit used;
      voq  = $urandom_range(voq_span - 1);
      used = 1'b0;
      foreach (pkt.voqs[index]) begin
        used |= (pkt.voqs[index] == voq);
      end
      if (!used) begin
        pkt.voqs.push_back(voq);
      end
    end
    nbeats = beats_of(pkt.length);
    for (int beat = 0; beat < nbeats; beat++) begin
      pkt.beats.push_back(random_beat());
    end
    pkt.released = 0;
    return pkt;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  function automatic void check_burst_end(entry_c entry);
    if (entry.end_expected_known && entry.end_seen_known &&
        (entry.end_expected != entry.end_seen)) begin
      fail($sformatf(
           "packet %0d on VOQ %0d: burst end %0d, expected %0d",
           entry.pkt.id,
           entry.voq,
           entry.end_seen,
           entry.end_expected
           ));
    end
  endfunction

  function automatic void check_gen(entry_c entry);
    if (entry.gen_expected_known && entry.gen_seen_known &&
        (entry.gen_expected % (1 << VOQ_GEN_W) != entry.gen_seen)) begin
      fail($sformatf(
           "packet %0d on VOQ %0d: generation %0d, its burst had %0d",
           entry.pkt.id,
           entry.voq,
           entry.gen_seen,
           entry.gen_expected % (1 << VOQ_GEN_W)
           ));
    end
  endfunction

  function automatic void check_beat(seg_beat_t beat);
    int      voq;
    packet_c pkt;
    int      expected_bytes;
    voq = beat_voq(beat);
    if (voq >= VOQS) begin
      fail($sformatf("beat names VOQ %0d outside the build", voq));
      return;
    end
    if (beat.sop) begin
      if (out_entry != null) begin
        fail($sformatf("sop inside packet %0d", out_entry.pkt.id));
      end
      // Entries already claimed by a flush are skipped
      while (out_index[voq] < lists[voq].size() && lists[voq][out_index[voq]].flushed) begin
        out_index[voq]++;
      end
      if (out_index[voq] >= lists[voq].size()) begin
        fail($sformatf("packet out of VOQ %0d, which holds none", voq));
        return;
      end
      out_entry      = lists[voq][out_index[voq]];
      out_index[voq] = out_index[voq] + 1;
      out_beat_index = 0;
    end
    if (out_entry == null) begin
      fail("beat outside a packet");
      return;
    end
    pkt = out_entry.pkt;
    if (out_entry.voq != voq) begin
      fail($sformatf("packet %0d of VOQ %0d came out on VOQ %0d", pkt.id, out_entry.voq, voq));
    end
    if (beat.data !== pkt.beats[out_beat_index]) begin
      fail($sformatf("packet %0d beat %0d data corrupted", pkt.id, out_beat_index));
    end
    expected_bytes = (out_beat_index == pkt.beats.size() - 1) ?
                     pkt.length - BEAT_BYTES * out_beat_index : BEAT_BYTES;
    if (int'(beat.bytes) != expected_bytes || int'(beat.length) != pkt.length ||
        int'(beat.src_port) != pkt.src_port || beat.mc != pkt.mc ||
        beat.sop != (out_beat_index == 0) ||
        beat.eop != (out_beat_index == pkt.beats.size() - 1)) begin
      fail($sformatf(
           "packet %0d beat %0d fields: bytes %0d len %0d src %0d mc %0d sop %0d eop %0d",
           pkt.id,
           out_beat_index,
           beat.bytes,
           beat.length,
           beat.src_port,
           beat.mc,
           beat.sop,
           beat.eop
           ));
    end
    if (!beat.eop && beat.burst_end) begin
      fail($sformatf("packet %0d: burst end before its last beat", pkt.id));
    end
    if (out_entry.gen_seen_known && int'(beat.gen) != out_entry.gen_seen) begin
      fail($sformatf("packet %0d: generation changed inside the packet", pkt.id));
    end
    out_entry.gen_seen_known = 1'b1;
    out_entry.gen_seen       = int'(beat.gen);
    check_gen(out_entry);
    if (beat.sop) begin
      int cells;
      cells = cells_of(pkt.length);
      if (int'(beat.cells) != cells || beat.pool != dev_pool[beat.dst_dev]) begin
        fail($sformatf("packet %0d: pool %0d with %0d cells, expected pool %0d with %0d", pkt.id, beat.pool,
                       beat.cells, dev_pool[beat.dst_dev], cells));
      end
      out_entry.pool  = int'(beat.pool);
      out_entry.cells = int'(beat.cells);
    end
    out_beat_index++;
    beats_seen++;
    if (beat.eop) begin
      // Half of the packets give their units back at once, as surplus does
      if (chance(50) && ret_every[out_entry.pool] == 0) begin
        pool_bulk.push_back(out_entry.cells);
        bulk_pool.push_back(out_entry.pool);
      end else begin
        pool_owed[out_entry.pool] += out_entry.cells;
      end
      out_entry.delivered      = 1'b1;
      out_entry.end_seen_known = 1'b1;
      out_entry.end_seen       = beat.burst_end;
      check_burst_end(out_entry);
      if (out_entry.claimed && out_entry.flushed) begin
        fail($sformatf("packet %0d delivered and flushed", pkt.id));
      end
      packets_delivered++;
      out_entry = null;
    end
  endfunction

  function automatic void check_report(burst_rpt_t report);
    burst_c sent;
    int     voq;
    int     balance;
    int     bytes;
    int     cost;
    int     count;
    entry_c entry;
    int     ended;
    bit     cut;
    bit     unfit;
    int     cells;
    if (bursts_sent.size() == 0) begin
      fail("report without a burst");
      return;
    end
    sent  = bursts_sent.pop_front();
    voq   = sent.voq;
    count = int'(report.packets);
    if (int'(report.voq) != voq || report.flush != sent.flush) begin
      fail($sformatf(
           "report for VOQ %0d flush %0d, burst was VOQ %0d flush %0d",
           report.voq,
           report.flush,
           voq,
           sent.flush
           ));
      return;
    end
    if (count > backlog(voq)) begin
      fail($sformatf("VOQ %0d burst took %0d packets of %0d", voq, count, backlog(voq)));
      return;
    end
    // A reset of the burst's device before its acceptance leaves it empty.
    // One after the acceptance stops it, so it takes nothing enqueued since.
    ended = 0;
    cut   = 1'b0;
    if (!sent.flush && pulse_cycles[voq_dev(voq)].size() > sent.gen) begin
      ended = pulse_cycles[voq_dev(voq)][sent.gen];
      cut   = 1'b1;
      if (ended <= sent.accept_cycle) begin
        stale_bursts++;
        if (count != 0) begin
          fail($sformatf(
               "VOQ %0d burst of generation %0d took %0d packets, its device reset at cycle %0d before acceptance at %0d",
               voq, sent.gen, count, ended, sent.accept_cycle));
        end
      end else begin
        cut_bursts++;
      end
    end
    balance = sent.balance;
    bytes   = 0;
    cost    = 0;
    cells   = 0;
    for (int index = 0; index < count; index++) begin
      entry = lists[voq][claim_index[voq]+index];
      if (!sent.flush && balance <= 0) begin
        fail($sformatf("VOQ %0d burst went on with balance %0d", voq, balance));
      end
      // Without the right a packet must cost less than the balance
      if (!sent.flush && !sent.right && (entry.pkt.length + OVERHEAD >= balance)) begin
        fail($sformatf("VOQ %0d took packet %0d of cost %0d at balance %0d without the right", voq,
                       entry.pkt.id, entry.pkt.length + OVERHEAD, balance));
      end
      if (cut && entry.enq_cycle >= ended) begin
        fail($sformatf(
             "VOQ %0d burst of generation %0d took packet %0d enqueued at cycle %0d, after its device reset at %0d",
             voq, sent.gen, entry.pkt.id, entry.enq_cycle, ended));
      end
      if (!sent.flush) begin
        entry.gen_expected_known = 1'b1;
        entry.gen_expected       = sent.gen;
        check_gen(entry);
      end
      entry.claimed            = 1'b1;
      entry.flushed            = sent.flush;
      // A burst stopped by a reset ends without a burst end on its last
      // packet, unless its balance ran out at that packet
      entry.end_expected_known = !sent.flush && !(cut && index == count - 1);
      entry.end_expected       = (index == count - 1);
      if (sent.flush && entry.delivered) begin
        fail($sformatf("packet %0d flushed after delivery", entry.pkt.id));
      end
      check_burst_end(entry);
      balance -= entry.pkt.length + OVERHEAD;
      bytes += entry.pkt.length;
      cost += entry.pkt.length + OVERHEAD;
      cells += cells_of(entry.pkt.length);
    end
    // Past its first packet a burst keeps within the cap of a link pool
    if (!sent.flush && is_link_pool(sent.pool) && count > 1 && cells > LINK_BURST_CELLS) begin
      fail($sformatf("VOQ %0d burst reserved %0d cells of link pool %0d in %0d packets", voq, cells, sent.pool,
                     count));
    end
    claim_index[voq] += count;
    if (int'(report.bytes) != bytes || int'(report.cost) != cost) begin
      fail($sformatf(
           "VOQ %0d report bytes %0d cost %0d, model %0d %0d",
           voq,
           report.bytes,
           report.cost,
           bytes,
           cost
           ));
    end
    // A burst without the right stops at a head that costs the balance or
    // more, and says so
    unfit = !report.empty && !sent.flush && balance > 0 && !cut && !sent.right &&
            (claim_index[voq] < lists[voq].size()) &&
            (lists[voq][claim_index[voq]].pkt.length + OVERHEAD >= balance);
    // A burst that its device's reset cut belongs to the ended session, and
    // pk_voq takes no unfit flag from its report
    if (!cut && (report.unfit != unfit)) begin
      fail($sformatf("VOQ %0d report unfit %0d at balance %0d, model %0d", voq, report.unfit, balance, unfit));
    end else if (unfit && (int'(report.head) != lists[voq][claim_index[voq]].pkt.length + OVERHEAD)) begin
      fail($sformatf("VOQ %0d unfit report gives head cost %0d, model %0d", voq, report.head,
                     lists[voq][claim_index[voq]].pkt.length + OVERHEAD));
    end else if (!cut && !unfit && (report.head != '0)) begin
      fail($sformatf("VOQ %0d report that is not unfit gives head cost %0d", voq, report.head));
    end
    if (unfit) begin
      unfit_ends++;
    end else if (!report.empty && !sent.flush && balance > 0 && !cut) begin
      // A burst may end early only because its pool was short
      if (refusals[voq_dev(voq)] > 0) begin
        refusals[voq_dev(voq)]--;
        early_ends++;
      end else begin
        fail($sformatf("VOQ %0d burst stopped with balance %0d and packets left", voq, balance));
      end
    end
    if (report.empty && (sent.flush || balance > 0) && claim_index[voq] < lists[voq].size() &&
        lists[voq][claim_index[voq]].enq_cycle < cycle - ENQ_VISIBLE_CYCLES - 4) begin
      fail($sformatf(
           "VOQ %0d reported empty with packet %0d queued since cycle %0d",
           voq,
           lists[voq][claim_index[voq]].pkt.id,
           lists[voq][claim_index[voq]].enq_cycle
           ));
    end
    if (sent.flush) begin
      descs_flushed += count;
    end
    bursts_done++;
  endfunction

  function automatic void check_release(page_rel_t rel);
    int      voq;
    entry_c  entry;
    packet_c pkt;
    int      expected;
    voq = int'(rel.voq);
    if (voq >= VOQS || rel_index[voq] >= lists[voq].size()) begin
      fail($sformatf("page release for VOQ %0d with nothing popped", voq));
      return;
    end
    entry = lists[voq][rel_index[voq]];
    rel_index[voq]++;
    pkt = entry.pkt;
    pkt.released++;
    entry.released = 1'b1;
    expected = (pkt.released == pkt.replicas) ? pkt.pages : 0;
    if (rel.mc != pkt.mc || int'(rel.pages) != expected) begin
      fail($sformatf(
           "release of packet %0d replica %0d/%0d: mc %0d pages %0d, expected %0d",
           pkt.id,
           pkt.released,
           pkt.replicas,
           rel.mc,
           rel.pages,
           expected
           ));
    end
    rels_seen++;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of stimulus and checks
  // ---------------------------------------------------------------------------

  task automatic step();
    bit wr_take;
    bit desc_take;
    bit burst_take;

    @(negedge clk);
    cycle++;
    rst_n = !reset_request;
    #1;

    // Peer resets, one cycle each
    peer_reset_valid = 1'b0;
    if (pulse_request < 0 && pulse_pct > 0 && chance(pulse_pct)) begin
      pulse_request = $urandom_range(pulse_devices - 1);
    end
    if (pulse_request >= 0 && rst_n) begin
      peer_reset_valid = 1'b1;
      peer_reset_dev   = DEV_W'(pulse_request);
      pulse_cycles[pulse_request].push_back(cycle);
      gen_model[pulse_request]++;
      pulses_sent++;
      pulse_request = -1;
    end

    // Handshakes of the last edge end their valids
    if (desc_taken) begin
      desc_valid = 1'b0;
      desc_taken = 1'b0;
    end
    if (burst_taken) begin
      burst_valid = 1'b0;
      burst_taken = 1'b0;
    end
    if (wr_taken) begin
      wr_valid = 1'b0;
      wr_taken = 1'b0;
    end

    // Valid-only outputs
    if (wr_done_valid) begin
      packet_c pkt;
      if (awaiting_done.size() == 0) begin
        fail("write done without a packet");
      end else begin
        pkt = awaiting_done.pop_front();
        if (wr_done.aborted != pkt.aborted || int'(wr_done.pages) != pages_of(pkt.length)) begin
          fail($sformatf(
               "packet %0d done: aborted %0d pages %0d, expected %0d %0d",
               pkt.id,
               wr_done.aborted,
               wr_done.pages,
               pkt.aborted,
               pages_of(
                   pkt.length
               )
               ));
        end
        pkt.pages      = int'(wr_done.pages);
        pkt.first_page = int'(wr_done.first_page);
        if (pkt.aborted) begin
          aborts_seen++;
        end else begin
          for (int replica = 0; replica < pkt.replicas; replica++) begin
            entry_c entry;
            entry     = new();
            entry.pkt = pkt;
            entry.voq = pkt.voqs[replica];
            desc_queue.push_back(entry);
          end
          if (pkt.mc) begin
            mc_chains++;
          end
        end
        progress_cycle = cycle;
      end
    end
    if (rpt_valid) begin
      check_report(rpt);
      last_report = rpt;
      reports_seen++;
      progress_cycle = cycle;
    end
    if (page_rel_valid) begin
      check_release(page_rel);
    end
    stats_dequeued += int'(stats.pkt_dequeued);
    stats_flushed += int'(stats.pkt_flushed);

    // Pool events and returns
    if (rst_n) begin
      if (pool_ended) begin
        refusals[pool_dev]++;
        ends_dev[pool_dev]++;
        refusals_total++;
      end
      if (pool_take) begin
        takes_total++;
        takes_dev[pool_dev]++;
      end
    end
    pool_free      = '0;
    pool_ret_valid = 1'b0;
    for (int p = 0; p < MAX_POOLS; p++) begin
      int units;
      units = (pool_owed[p] < 2) ? pool_owed[p] : 2;
      // A pool can also give one unit back every few cycles, as a link does
      if (ret_every[p] > 0) begin
        units = (cycle % ret_every[p] == 0 && pool_owed[p] > 0) ? 1 : 0;
      end
      if (units > 0 && !chance(ret_stall_pct[p])) begin
        pool_free[p] = 2'(units);
        pool_owed[p] -= units;
      end
    end
    if (pool_bulk.size() > 0 && !chance(ret_stall_pct[bulk_pool[0]])) begin
      pool_ret_valid = 1'b1;
      pool_ret.pool  = POOL_W'(bulk_pool.pop_front());
      pool_ret.cells = (PKT_CELLS_W + 1)'(pool_bulk.pop_front());
    end

    // Output beats
    seg_ready = !chance(seg_stall_pct);
    if (seg_valid && seg_ready) begin
      check_beat(seg);
      if (first_beat_cycle < 0) begin
        first_beat_cycle = cycle;
      end
      last_beat_cycle = cycle;
      measured_beats++;
      progress_cycle = cycle;
    end

    // Writer
    if (wr_packet == null && gen_packets && writing.size() + desc_queue.size() < max_outstanding &&
        int'(free_pages) > 2 * MAX_PKT_PAGES && int'(free_descs) > 8 + desc_queue.size()) begin
      wr_packet     = new_packet();
      wr_beat_index = 0;
      all_packets.push_back(wr_packet);
    end
    if (wr_packet != null && !wr_presenting && !chance(wr_gap_pct)) begin
      wr_presenting = 1'b1;
      wr.data       = wr_packet.beats[wr_beat_index];
      wr.sop        = (wr_beat_index == 0);
      wr.eop        = (wr_beat_index == wr_packet.beats.size() - 1);
      wr.discard    = wr.eop && wr_packet.aborted;
    end
    wr_valid = wr_presenting;

    // Descriptors
    if (!desc_valid && desc_queue.size() > 0 && !chance(desc_gap_pct)) begin
      entry_c  entry;
      packet_c pkt;
      entry           = desc_queue[0];
      pkt             = entry.pkt;
      desc            = '0;
      desc.voq        = VOQ_W'(entry.voq);
      desc.first_page = PAGE_W'(pkt.first_page);
      desc.length     = LEN_W'(pkt.length);
      desc.src_port   = PORT_W'(pkt.src_port);
      desc.pages      = PKT_PAGES_W'(pkt.pages);
      desc.mc         = pkt.mc;
      desc.set_refs   = pkt.mc && (entry.voq == pkt.voqs[0]);
      desc.refs       = MC_REFS_W'(pkt.replicas);
      desc_valid      = 1'b1;
    end

    // Bursts
    if (!burst_valid && burst_queue.size() > 0) begin
      burst_c next;
      next           = burst_queue[0];
      burst          = '0;
      burst.voq      = VOQ_W'(next.voq);
      burst.balance  = BAL_W'(next.balance);
      burst.dst_dev  = DEV_W'(next.voq / (32 * CLASSES));
      burst.dst_port = PORT_W'((next.voq / CLASSES) % 32);
      burst.flush    = next.flush;
      next.gen       = gen_model[voq_dev(next.voq)];
      burst.gen      = VOQ_GEN_W'(next.gen);
      burst.right    = next.right;
      burst_valid    = 1'b1;
    end else if (!burst_valid && gen_bursts && !chance(burst_gap_pct)) begin
      burst_c next;
      int     voq;
      next = new();
      voq  = $urandom_range(voq_span - 1);
      // Mostly VOQs that hold packets, found by a short random probe
      for (int probe = 0; probe < 8 && backlog(voq) == 0; probe++) begin
        voq = $urandom_range(voq_span - 1);
      end
      next.voq = voq;
      next.flush = chance(flush_pct);
      next.balance = race_balance ? int'($urandom_range(400, 1)) :
          chance(10) ? -int'($urandom_range(200)) : chance(20) ? int'($urandom_range(100, 1)) :
          chance(50) ? int'($urandom_range(4096, 1)) : int'($urandom_range(40000, 1));
      next.right = chance(50);
      burst_queue.push_back(next);
      burst          = '0;
      burst.voq      = VOQ_W'(next.voq);
      burst.balance  = BAL_W'(next.balance);
      burst.dst_dev  = DEV_W'(next.voq / (32 * CLASSES));
      burst.dst_port = PORT_W'((next.voq / CLASSES) % 32);
      burst.flush    = next.flush;
      next.gen       = gen_model[voq_dev(next.voq)];
      burst.gen      = VOQ_GEN_W'(next.gen);
      burst.right    = next.right;
      burst_valid    = 1'b1;
    end

    #1;
    wr_take    = wr_valid && wr_ready;
    desc_take  = desc_valid && desc_ready;
    burst_take = burst_valid && burst_ready;

    if (wr_take) begin
      wr_presenting = 1'b0;
      wr_taken      = 1'b1;
      if (wr.eop) begin
        awaiting_done.push_back(wr_packet);
        packets_written++;
        wr_packet = null;
      end else begin
        wr_beat_index++;
      end
      progress_cycle = cycle;
    end
    if (desc_take) begin
      entry_c entry;
      entry           = desc_queue.pop_front();
      entry.enq_cycle = cycle;
      lists[entry.voq].push_back(entry);
      descs_enqueued++;
      desc_taken     = 1'b1;
      progress_cycle = cycle;
    end
    if (burst_take) begin
      burst_queue[0].accept_cycle = cycle;
      burst_queue[0].pool         = int'(dev_pool[voq_dev(burst_queue[0].voq)]);
      bursts_sent.push_back(burst_queue.pop_front());
      burst_taken    = 1'b1;
      progress_cycle = cycle;
    end

    if (rst_n && cycle - progress_cycle > WATCHDOG_CYCLES) begin
      fail($sformatf(
           {
             "no progress for %0d cycles (burst %0d/%0d, %0d sent, descriptor %0d/%0d, ",
             "%0d queued, write %0d/%0d)"
           },
           WATCHDOG_CYCLES,
           burst_valid,
           burst_ready,
           bursts_sent.size(),
           desc_valid,
           desc_ready,
           desc_queue.size(),
           wr_valid,
           wr_ready
           ));
      progress_cycle = cycle;
    end
  endtask

  task automatic run_cycles(int cycles);
    for (int index = 0; index < cycles && failures == 0; index++) begin
      step();
    end
  endtask

  // The reset changes at the falling edge, with the other inputs. The
  // outputs are flops, which the reset clears at its first rising edge, so
  // they are checked from the second cycle of reset on.
  task automatic reset_dut(int cycles);
    reset_request = 1'b1;
    for (int index = 0; index < cycles; index++) begin
      step();
      if ((index > 0) && (wr_ready || desc_ready || burst_ready || seg_valid || rpt_valid ||
                          page_rel_valid || wr_done_valid)) begin
        fail("handshake active in reset");
      end
      reset_model();
    end
    reset_request  = 1'b0;
    progress_cycle = cycle;
  endtask

  // The table walk clears one entry per cycle, so the descriptor port must be
  // ready within the larger table's depth and a few cycles of pipeline
  task automatic wait_init();
    int limit;
    limit = cycle + (VOQS > PAGES ? VOQS : PAGES) + 16;
    while (!desc_ready && cycle < limit) begin
      step();
      progress_cycle = cycle;
    end
    if (!desc_ready) begin
      fail("descriptor port not ready within the table walk after reset");
    end
  endtask

  function automatic bit all_out();
    for (int voq = 0; voq < VOQS; voq++) begin
      if (rel_index[voq] < claim_index[voq]) begin
        return 1'b0;
      end
      for (int index = out_index[voq]; index < claim_index[voq]; index++) begin
        if (!lists[voq][index].flushed) begin
          return 1'b0;
        end
      end
    end
    return out_entry == null;
  endfunction

  // Stop new traffic, then flush or dequeue every VOQ until all is out
  task automatic drain();
    int limit;
    gen_packets = 1'b0;
    gen_bursts  = 1'b0;
    limit       = cycle + 400000;
    while ((wr_packet != null || awaiting_done.size() > 0 || desc_queue.size() > 0 ||
            desc_valid) && cycle < limit && failures == 0) begin
      step();
    end
    // A burst can end short of its pool's room, so the VOQs are visited
    // until they are empty
    for (int round = 0; round < 64 && failures == 0; round++) begin
      bit any;
      any = 1'b0;
      for (int voq = 0; voq < VOQS; voq++) begin
        if (backlog(voq) > 0) begin
          burst_c next;
          next         = new();
          next.voq     = voq;
          next.flush   = chance(50);
          next.balance = 1 << 22;
          burst_queue.push_back(next);
          any = 1'b1;
        end
      end
      if (!any) break;
      while ((burst_queue.size() > 0 || burst_valid || bursts_sent.size() > 0) && cycle < limit &&
             failures == 0) begin
        step();
      end
    end
    // Then every claimed packet must come out and be released
    seg_stall_pct = 0;
    while (!all_out() && cycle < limit && failures == 0) begin
      step();
    end
    // Every unit back in its pool
    for (int p = 0; p < MAX_POOLS; p++) begin
      ret_stall_pct[p] = 0;
      ret_every[p]     = 0;
    end
    limit = cycle + 4000;
    while ((pool_bulk.size() > 0 || pool_owed.sum() > 0) && cycle < limit && failures == 0) begin
      step();
    end
    run_cycles(4);
    // Flushed chains are walked and freed behind their releases
    limit = cycle + 4000;
    while ((int'(free_pages) != PAGES || int'(free_descs) != DESCS) && cycle < limit &&
           failures == 0) begin
      step();
    end
    run_cycles(20);
  endtask

  function automatic void final_checks();
    int held;
    for (int voq = 0; voq < VOQS; voq++) begin
      if (backlog(voq) != 0) begin
        fail($sformatf("VOQ %0d still holds %0d packets", voq, backlog(voq)));
      end
      foreach (lists[voq][index]) begin
        entry_c entry;
        entry = lists[voq][index];
        if (!entry.released) begin
          fail($sformatf("packet %0d on VOQ %0d never released", entry.pkt.id, voq));
        end
        if (!entry.flushed && !entry.delivered) begin
          fail($sformatf("packet %0d on VOQ %0d never delivered", entry.pkt.id, voq));
        end
      end
    end
    foreach (all_packets[index]) begin
      packet_c pkt;
      pkt = all_packets[index];
      if (!pkt.aborted && pkt.released != pkt.replicas) begin
        fail($sformatf("packet %0d released %0d of %0d replicas", pkt.id, pkt.released, pkt.replicas
             ));
      end
    end
    held = PAGES - int'(free_pages);
    if (held != 0) begin
      fail($sformatf("%0d pages not returned", held));
    end
    if (int'(free_descs) != DESCS) begin
      fail($sformatf("%0d descriptors not returned", DESCS - int'(free_descs)));
    end
    if (stats_dequeued + stats_flushed != rels_seen || stats_flushed != descs_flushed) begin
      fail($sformatf(
           "statistics: dequeued %0d flushed %0d, releases %0d flushed %0d",
           stats_dequeued,
           stats_flushed,
           rels_seen,
           descs_flushed
           ));
    end
    if (out_entry != null) begin
      fail("output stopped inside a packet");
    end
    for (int p = 0; p < POOLS; p++) begin
      if (!pool_idle[p]) begin
        fail($sformatf("pool %0d: not every unit came back", p));
      end
    end
    if (takes_total != packets_delivered - delivered_reset) begin
      fail($sformatf("%0d packets taken from pools, %0d delivered", takes_total, packets_delivered - delivered_reset));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic void defaults();
    gen_packets     = 1'b0;
    gen_bursts      = 1'b0;
    max_outstanding = 64;
    wr_gap_pct      = 10;
    desc_gap_pct    = 10;
    burst_gap_pct   = 30;
    seg_stall_pct   = 20;
    mc_pct          = 20;
    abort_pct       = 2;
    flush_pct       = 4;
    small_pct       = 60;
    voq_span        = 48;
    fixed_length    = 0;
    race_balance    = 1'b0;
    pulse_pct       = 0;
    pulse_devices   = 1;
    for (int d = 0; d < int'(BUILD.devices); d++) dev_pool[d] = POOL_W'(1);
    for (int p = 0; p < MAX_POOLS; p++) begin
      pool_live[p]     = p < POOLS;
      ret_stall_pct[p] = 0;
      ret_every[p]     = 0;
    end
  endfunction

  task automatic test_random(int cycles);
    gen_packets = 1'b1;
    gen_bursts  = 1'b1;
    run_cycles(cycles / 2);
    // Second half: wide VOQ spread and heavier backpressure
    voq_span      = VOQS;
    seg_stall_pct = 50;
    run_cycles(cycles / 2);
    drain();
    final_checks();
    if (packets_written < 100 || bursts_done < 100 || mc_chains < 10 || aborts_seen == 0 || unfit_ends == 0) begin
      fail($sformatf(
           "weak stimulus: %0d packets, %0d bursts, %0d chains, %0d aborts, %0d unfit stops",
           packets_written,
           bursts_done,
           mc_chains,
           aborts_seen,
           unfit_ends
           ));
    end
  endtask

  // Short packets on a few VOQs at full rate at both ends, so pops catch up
  // with enqueues and meet them on the same list
  task automatic test_race(int cycles);
    voq_span        = 4;
    small_pct       = 100;
    max_outstanding = 8;
    wr_gap_pct      = 0;
    desc_gap_pct    = 0;
    burst_gap_pct   = 0;
    seg_stall_pct   = 5;
    flush_pct       = 2;
    race_balance    = 1'b1;
    gen_packets     = 1'b1;
    gen_bursts      = 1'b1;
    run_cycles(cycles);
    drain();
    final_checks();
  endtask

  // Load packets of one length onto the given VOQs and wait until queued
  task automatic preload(int voqs[$], int per_voq, int length);
    fixed_length = length;
    mc_pct       = 0;
    abort_pct    = 0;
    wr_gap_pct   = 0;
    desc_gap_pct = 0;
    for (int round = 0; round < per_voq; round++) begin
      foreach (voqs[index]) begin
        packet_c pkt;
        pkt = new_packet();
        pkt.voqs.delete();
        pkt.voqs.push_back(voqs[index]);
        writing.push_back(pkt);
      end
    end
    while ((writing.size() > 0 || wr_packet != null || awaiting_done.size() > 0 ||
            desc_queue.size() > 0 || desc_valid) && failures == 0) begin
      if (wr_packet == null && writing.size() > 0) begin
        wr_packet     = writing.pop_front();
        wr_beat_index = 0;
        all_packets.push_back(wr_packet);
      end
      step();
    end
    run_cycles(20);
  endtask

  // One VOQ of 64-byte packets must give one packet per cycle
  task automatic test_rate_one_voq();
    int voqs  [$];
    int count;
    count = (PAGES / 4 < 256) ? PAGES / 4 : 256;
    voqs.push_back(5);
    preload(voqs, count, 64);
    seg_stall_pct = 0;
    begin
      burst_c next;
      next         = new();
      next.voq     = 5;
      next.balance = 1 << 22;
      next.flush   = 1'b0;
      burst_queue.push_back(next);
    end
    first_beat_cycle = -1;
    measured_beats   = 0;
    run_cycles(count + 100);
    if (measured_beats != count) begin
      fail($sformatf("%0d of %0d packets came out", measured_beats, count));
    end else if (last_beat_cycle - first_beat_cycle + 1 != count) begin
      fail($sformatf("%0d packets took %0d cycles", count, last_beat_cycle - first_beat_cycle + 1));
    end
    drain();
    final_checks();
  endtask

  // Bursts of one or two 64-byte packets over many VOQs, with repeats of
  // the same VOQ, must follow each other with no idle cycle
  task automatic test_rate_bursts();
    int voqs[$];
    int left[$];
    int per_voq;
    int total;
    int last_pick;
    int before_pick;
    per_voq = 4;
    for (int voq = 0; voq < 48; voq++) begin
      voqs.push_back(voq * 3 + 1);
      left.push_back(per_voq);
    end
    preload(voqs, per_voq, 64);
    seg_stall_pct = 0;
    total         = 0;
    last_pick     = -1;
    before_pick   = -1;
    // Sometimes the same VOQ twice in a row, sometimes a VOQ again after
    // one other
    while (total < per_voq * voqs.size()) begin
      burst_c next;
      int     pick;
      if (last_pick >= 0 && left[last_pick] > 0 && chance(25)) begin
        pick = last_pick;
      end else if (before_pick >= 0 && left[before_pick] > 0 && chance(25)) begin
        pick = before_pick;
      end else begin
        do begin
          pick = $urandom_range(voqs.size() - 1);
        end while (left[pick] == 0);
      end
      next       = new();
      next.voq   = voqs[pick];
      next.flush = 1'b0;
      if (left[pick] >= 2 && chance(40)) begin
        next.balance = OVERHEAD + 64 + 1;
        left[pick] -= 2;
        total += 2;
      end else begin
        next.balance = 1;
        left[pick] -= 1;
        total += 1;
      end
      burst_queue.push_back(next);
      before_pick = last_pick;
      last_pick   = pick;
    end
    first_beat_cycle = -1;
    measured_beats   = 0;
    run_cycles(total + 100);
    if (measured_beats != total) begin
      fail($sformatf("%0d of %0d packets came out", measured_beats, total));
    end else if (last_beat_cycle - first_beat_cycle + 1 != total) begin
      fail($sformatf(
           "%0d packets in one- and two-packet bursts took %0d cycles",
           total,
           last_beat_cycle - first_beat_cycle + 1
           ));
    end
    drain();
    final_checks();
  endtask

  // Reset in mid-traffic, a write in the first cycle after it, then traffic
  task automatic test_reset(int cycles);
    gen_packets = 1'b1;
    gen_bursts  = 1'b1;
    run_cycles(cycles);
    reset_dut(3);
    // First cycle after reset: a write is offered at once
    defaults();
    gen_packets = 1'b1;
    wr_gap_pct  = 0;
    step();
    wr_gap_pct = 10;
    if (!wr_valid) begin
      fail("no write offered in the first cycle after reset");
    end
    run_cycles(20);
    wait_init();
    if (int'(free_descs) != DESCS) begin
      fail($sformatf("free descriptors %0d after reset", free_descs));
    end
    gen_bursts = 1'b1;
    run_cycles(cycles);
    drain();
    final_checks();
  endtask

  task automatic queue_burst(int voq, int balance);
    burst_c next;
    next         = new();
    next.voq     = voq;
    next.balance = balance;
    next.flush   = 1'b0;
    burst_queue.push_back(next);
  endtask

  task automatic queue_flush(int voq);
    burst_c next;
    next       = new();
    next.voq   = voq;
    next.flush = 1'b1;
    burst_queue.push_back(next);
  endtask

  // Peer resets under traffic. Directed first: a reset in the middle of a
  // long burst, one while four bursts of the device wait in the engine,
  // and one of another device. Then random resets of four devices.
  task automatic test_peer_reset(int cycles);
    int voqs[$];
    int dev_voq;
    int other_voq;
    int waited;
    int cut_before;
    int stale_before;
    int delivered_before;
    dev_voq   = 1 * 32 * CLASSES + 3 * CLASSES + 2;
    other_voq = 2 * 32 * CLASSES + 5 * CLASSES + 1;
    voqs.push_back(dev_voq);
    voqs.push_back(other_voq);
    preload(voqs, 40, 300);
    seg_stall_pct = 30;

    // Mid-burst: the device resets once beats of the burst have come out
    cut_before = cut_bursts;
    delivered_before = packets_delivered;
    queue_burst(dev_voq, 1 << 20);
    queue_burst(other_voq, 1 << 20);
    waited = 0;
    while (packets_delivered < delivered_before + 3 && waited < 2000 && failures == 0) begin
      step();
      waited++;
    end
    pulse_request = 1;
    // New packets for the device arrive after the reset and must wait for
    // a burst of the new generation
    preload(voqs, 4, 200);
    run_cycles(400);
    if (cut_bursts != cut_before + 1) begin
      fail($sformatf("%0d bursts cut by the reset in mid-burst, expected 1", cut_bursts - cut_before));
    end
    if (backlog(dev_voq) == 0) begin
      fail("the reset in mid-burst did not stop the burst");
    end
    if (backlog(other_voq) != 0) begin
      fail($sformatf("the burst of another device left %0d packets", backlog(other_voq)));
    end
    queue_burst(dev_voq, 1 << 20);
    run_cycles(600);
    if (backlog(dev_voq) != 0) begin
      fail($sformatf("a burst of the new generation left %0d packets", backlog(dev_voq)));
    end

    // Bursts waiting in the engine behind one that the held output stops:
    // the device resets while four wait and one more is offered
    voqs.delete();
    voqs.push_back(dev_voq);
    preload(voqs, 20, 100);
    voqs.delete();
    voqs.push_back(other_voq);
    preload(voqs, 40, 100);
    seg_stall_pct = 100;
    stale_before  = stale_bursts;
    cut_before    = cut_bursts;
    queue_burst(other_voq, 1 << 20);
    for (int index = 0; index < 6; index++) begin
      queue_burst(dev_voq, 150);
    end
    run_cycles(100);
    if (burst_queue.size() != 2) begin
      fail($sformatf("%0d bursts not accepted behind a held output, expected 2", burst_queue.size()));
    end
    pulse_request = 1;
    run_cycles(10);
    seg_stall_pct = 0;
    run_cycles(600);
    if (stale_bursts - stale_before != 1 || cut_bursts - cut_before != 4) begin
      fail($sformatf(
           "%0d bursts emptied and %0d stopped by a reset while waiting, expected 1 and 4",
           stale_bursts - stale_before,
           cut_bursts - cut_before
           ));
    end
    if (backlog(dev_voq) != 20 - 2) begin
      fail($sformatf("VOQ %0d holds %0d packets after one burst of the new generation, expected 18",
                     dev_voq, backlog(dev_voq)));
    end
    queue_burst(dev_voq, 1 << 20);
    queue_burst(other_voq, 1 << 20);
    run_cycles(600);

    // Random resets of four devices under random traffic
    defaults();
    voq_span      = (VOQS < 4 * 32 * CLASSES) ? VOQS : 4 * 32 * CLASSES;
    pulse_devices = 4;
    pulse_pct     = 1;
    gen_packets   = 1'b1;
    gen_bursts    = 1'b1;
    run_cycles(cycles);
    pulse_pct = 0;
    drain();
    final_checks();
    if (pulses_sent < 10 || stale_bursts == 0 || cut_bursts < 2) begin
      fail($sformatf(
           "weak stimulus: %0d resets, %0d bursts emptied, %0d cut",
           pulses_sent,
           stale_bursts,
           cut_bursts
           ));
    end
  endtask

  // Devices 0 and 1 share a link pool whose units come back slowly, device
  // 2 has the group pool. Bursts to the link pool end on its room, and the
  // group pool's device keeps being served. Then the link pool takes no
  // burst for a while, and no packet of its devices may be popped.
  task automatic test_pool(int cycles);
    int taken_before[3];
    dev_pool[0]       = POOL_W'(2);
    dev_pool[1]       = POOL_W'(2);
    ret_stall_pct[2]  = 85;
    small_pct         = 20;
    voq_span          = 3 * 32 * CLASSES;
    gen_packets       = 1'b1;
    gen_bursts        = 1'b1;
    run_cycles(cycles / 4);
    for (int d = 0; d < 3; d++) taken_before[d] = takes_dev[d];
    run_cycles(cycles / 4);
    if (ends_dev[0] + ends_dev[1] == 0 || early_ends == 0) begin
      fail($sformatf("%0d bursts ended by the link pool, %0d early report ends", ends_dev[0] + ends_dev[1], early_ends));
    end
    if (takes_dev[2] == taken_before[2]) begin
      fail("the device of the group pool was not served while the link pool was short");
    end
    pool_live[2] = 1'b0;
    run_cycles(60);
    for (int d = 0; d < 3; d++) taken_before[d] = takes_dev[d];
    run_cycles(cycles / 4);
    if (takes_dev[0] + takes_dev[1] != taken_before[0] + taken_before[1]) begin
      fail("packets popped on a pool that takes no burst");
    end
    pool_live[2] = 1'b1;
    run_cycles(cycles / 4);
    drain();
    final_checks();
    $display("INFO pool: %0d packets taken, %0d bursts ended by their pool, %0d reported early", takes_total,
             refusals_total, early_ends);
  endtask

  // Turn ends. Device 0 with 9,216-byte packets and device 1 with 1,500-byte
  // packets share link pool 2, whose units are held back. Device 1 leaves 35
  // units, device 0 is refused and takes the turn, and the pool is then let
  // open again, so that only the turn keeps device 1 from starting. Each case
  // removes device 0's claim in its own way, and a burst of device 1 must
  // start soon after.
  localparam int TURN_POOL      = 2;
  localparam int TURN_END_LIMIT = 24;

  typedef enum int {
    TURN_FLUSH,
    TURN_RESET,
    TURN_ZERO_BALANCE,
    TURN_LEAVE,
    TURN_MOVE
  } turn_case_e;

  task automatic wait_bursts(int max_cycles);
    int limit;
    limit = cycle + max_cycles;
    while ((burst_queue.size() > 0 || burst_valid || bursts_sent.size() > 0) && cycle < limit &&
           failures == 0) begin
      step();
    end
  endtask

  task automatic wait_pool_idle(int pool);
    int limit;
    limit = cycle + 4000;
    while ((!all_out() || pool_bulk.size() > 0 || pool_owed.sum() > 0 || !pool_idle[pool]) &&
           cycle < limit && failures == 0) begin
      step();
    end
    if (!pool_idle[pool]) begin
      fail($sformatf("pool %0d not idle before a turn case", pool));
    end
  endtask

  function automatic bit voq_in_flight(int voq);
    foreach (bursts_sent[index]) begin
      if (bursts_sent[index].voq == voq) return 1'b1;
    end
    foreach (burst_queue[index]) begin
      if (burst_queue[index].voq == voq) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic turn_case(turn_case_e kind, output int waited);
    int     owner_voq;
    int     other_voq;
    int     taken;
    int     event_cycle;
    int     limit;
    int     end_limit;
    int     voqs       [$];
    burst_c trigger;
    owner_voq = (0 * 32 + 3) * CLASSES;
    other_voq = (1 * 32 + 5) * CLASSES + 1;
    waited    = -1;

    // Packets on both VOQs, every unit of the pool back
    seg_stall_pct           = 0;
    ret_stall_pct[TURN_POOL] = 0;
    wait_pool_idle(TURN_POOL);
    voqs.push_back(owner_voq);
    preload(voqs, 2, MAX_PKT_BYTES);
    voqs.delete();
    voqs.push_back(other_voq);
    preload(voqs, 8, 1500);

    // Three packets of device 1 hold 21 units, and none come back
    ret_stall_pct[TURN_POOL] = 100;
    queue_burst(other_voq, 3 * (1500 + OVERHEAD));
    wait_bursts(400);
    if (int'(pool_room[TURN_POOL]) != LINK_POOL_CELLS - 21) begin
      fail($sformatf("turn case %s: pool room %0d, expected %0d", kind.name(), pool_room[TURN_POOL],
                     LINK_POOL_CELLS - 21));
    end

    // Device 0 is refused and owns the turn
    queue_burst(owner_voq, 1 << 20);
    wait_bursts(400);
    if (!pool_owner_valid[TURN_POOL] || int'(pool_owner[TURN_POOL]) != 0) begin
      fail($sformatf("turn case %s: device 0 does not own the turn of pool %0d", kind.name(), TURN_POOL));
    end

    // The pool opens, and device 1 is still held off
    ret_stall_pct[TURN_POOL] = 0;
    limit = cycle + 400;
    while (!pool_open[TURN_POOL] && cycle < limit && failures == 0) begin
      step();
    end
    ret_stall_pct[TURN_POOL] = 100;
    taken = takes_dev[1];
    queue_burst(other_voq, 1 << 20);
    wait_bursts(400);
    if (takes_dev[1] != taken) begin
      fail($sformatf("turn case %s: device 1 started while device 0 owned the turn", kind.name()));
    end
    if (!pool_open[TURN_POOL] || !pool_owner_valid[TURN_POOL]) begin
      fail($sformatf("turn case %s: weak stimulus, pool %0d open %0d, turn held %0d", kind.name(), TURN_POOL,
                     pool_open[TURN_POOL], pool_owner_valid[TURN_POOL]));
    end

    // The event that ends the turn
    trigger = null;
    case (kind)
      TURN_FLUSH: begin
        trigger       = new();
        trigger.voq   = owner_voq;
        trigger.flush = 1'b1;
      end
      TURN_ZERO_BALANCE: begin
        trigger         = new();
        trigger.voq     = owner_voq;
        trigger.balance = 0;
      end
      TURN_MOVE: begin
        dev_pool[0] = POOL_W'(TURN_POOL + 1);
        run_cycles(2);
        trigger         = new();
        trigger.voq     = owner_voq;
        trigger.balance = 1 << 20;
      end
      TURN_LEAVE: begin
        dev_pool[0] = POOL_W'(POOL_NONE);
        event_cycle = cycle + 1;
      end
      default: pulse_request = 0;
    endcase
    // The placement is checked one pool per cycle
    end_limit = TURN_END_LIMIT + ((kind == TURN_LEAVE) ? POOLS : 0);
    if (kind == TURN_LEAVE) begin
      step();
    end else if (trigger != null) begin
      trigger.accept_cycle = -1;
      burst_queue.push_back(trigger);
      limit = cycle + 100;
      while (trigger.accept_cycle < 0 && cycle < limit && failures == 0) begin
        step();
      end
      event_cycle = trigger.accept_cycle;
    end else begin
      step();
      event_cycle = pulse_cycles[0][pulse_cycles[0].size()-1];
    end

    // Device 1 offers bursts from the event on until one pops
    limit = event_cycle + 600;
    while (takes_dev[1] == taken && cycle < limit && failures == 0) begin
      if (!voq_in_flight(other_voq)) begin
        queue_burst(other_voq, 1 << 20);
      end
      step();
    end
    if (takes_dev[1] == taken) begin
      fail($sformatf("turn case %s: device 1 did not start within %0d cycles", kind.name(), limit - event_cycle));
    end else begin
      waited = cycle - event_cycle;
      if (waited > end_limit) begin
        fail($sformatf("turn case %s: device 1 started %0d cycles after the event, limit %0d", kind.name(),
                       waited, end_limit));
      end
    end

    // Units back, both VOQs emptied
    ret_stall_pct[TURN_POOL] = 0;
    wait_bursts(2000);
    queue_flush(owner_voq);
    queue_flush(other_voq);
    wait_bursts(2000);
    wait_pool_idle(TURN_POOL);
    wait_pool_idle(TURN_POOL + 1);
    dev_pool[0] = POOL_W'(TURN_POOL);
  endtask

  // A turn must outlast its age limit while the pool stays short. A 9,216-byte
  // packet of device 1 leaves 16 units of pool 2, which then regains one unit
  // in 25 cycles, so the pool opens only after about 625 cycles. Device 1
  // keeps a burst offered, and device 0 offers one every 40 cycles as a
  // refused VOQ comes back through the scheduler. Device 0 holds back while
  // the pool is one unit short of open, and until it has been open for 24
  // cycles, so that device 1 meets the open pool while device 0 owns its
  // turn. No packet of device 1 may pop before device 0's.
  localparam int TURN_OPEN_WAIT = 24;

  task automatic turn_hold(output int held, output int refused_open);
    int owner_voq;
    int other_voq;
    int taken;
    int refused_at;
    int offered_at;
    int opened_at;
    int ends_before;
    int limit;
    int voqs      [$];
    owner_voq    = (0 * 32 + 3) * CLASSES;
    other_voq    = (1 * 32 + 5) * CLASSES + 1;
    held         = -1;
    refused_open = 0;

    seg_stall_pct = 0;
    wait_pool_idle(TURN_POOL);
    voqs.push_back(owner_voq);
    preload(voqs, 1, MAX_PKT_BYTES);
    voqs.delete();
    voqs.push_back(other_voq);
    preload(voqs, 1, MAX_PKT_BYTES);
    preload(voqs, 12, 1500);

    ret_every[TURN_POOL] = 25;
    queue_burst(other_voq, MAX_PKT_BYTES + OVERHEAD);
    wait_bursts(400);
    queue_burst(owner_voq, 1 << 20);
    wait_bursts(400);
    if (!pool_owner_valid[TURN_POOL] || int'(pool_owner[TURN_POOL]) != 0 ||
        int'(pool_room[TURN_POOL]) >= OPEN_CELLS - 20) begin
      fail($sformatf("turn hold: device 0 does not own the turn of pool %0d, or %0d units free", TURN_POOL,
                     pool_room[TURN_POOL]));
    end
    refused_at = cycle;

    taken      = takes_dev[1];
    offered_at = cycle;
    opened_at  = -1;
    limit      = cycle + 3000;
    while (backlog(owner_voq) > 0 && cycle < limit && failures == 0) begin
      if (!pool_open[TURN_POOL]) begin
        opened_at = -1;
      end else if (opened_at < 0) begin
        opened_at = cycle;
      end
      if (!voq_in_flight(other_voq)) begin
        queue_burst(other_voq, 1 << 20);
      end
      if (!voq_in_flight(owner_voq) && cycle - offered_at >= 40 &&
          (opened_at < 0 ? int'(pool_room[TURN_POOL]) < OPEN_CELLS - 1
                         : cycle - opened_at >= TURN_OPEN_WAIT)) begin
        queue_burst(owner_voq, 1 << 20);
        offered_at = cycle;
      end
      ends_before = ends_dev[1];
      step();
      if (ends_dev[1] != ends_before && pool_open[TURN_POOL]) begin
        refused_open++;
      end
      if (takes_dev[1] != taken) begin
        fail($sformatf("turn hold: device 1 started %0d cycles after device 0 took the turn", cycle - refused_at));
      end
    end
    if (backlog(owner_voq) > 0) begin
      fail("turn hold: the packet of device 0 did not pop");
    end
    held = cycle - refused_at;
    if (held <= 512 || refused_open == 0) begin
      fail($sformatf("turn hold: weak stimulus, the pool refilled in %0d cycles, device 1 refused %0d times open",
                     held, refused_open));
    end

    ret_every[TURN_POOL] = 0;
    wait_bursts(2000);
    queue_flush(other_voq);
    wait_bursts(2000);
    wait_pool_idle(TURN_POOL);
  endtask

  task automatic test_turn();
    int waited[5];
    int held;
    int refused_open;
    dev_pool[0] = POOL_W'(TURN_POOL);
    dev_pool[1] = POOL_W'(TURN_POOL);
    for (int kind = TURN_FLUSH; kind <= TURN_MOVE && failures == 0; kind++) begin
      turn_case(turn_case_e'(kind), waited[kind]);
    end
    if (failures == 0) begin
      turn_hold(held, refused_open);
    end
    drain();
    final_checks();
    $display("INFO turn: device 1 started %0d, %0d, %0d, %0d and %0d cycles after a flush, a peer reset, %s",
             waited[0], waited[1], waited[2], waited[3], waited[4],
             "a zero balance, a placement on no pool and a burst on another pool");
    $display("INFO turn: device 0 kept its turn for %0d cycles until its packet fitted, device 1 refused %0d times %s",
             held, refused_open, "on the open pool");
  endtask

  // Directed cases of the link pool rules on link pool 2: the cap on a burst
  // of 1,500-byte packets, a 9,216-byte first packet that goes alone, and
  // starts that find room for their packet but not an open pool. The group
  // and loopback pools take the same bursts whole. Each case places its
  // device, loads packets, runs one burst with the pool's returns held and
  // checks the report and the room left, and may then let every unit back.
  // A device changes its pool only once every unit of the case before has
  // come back, and the packets loaded next let the placement settle.
  localparam int SIDE_POOL = 2;

  typedef struct {
    string name;
    int    device;
    int    pool;
    int    counts[2];
    int    lengths[2];
    int    packets;
    bit    empty;
    int    room;
    bit    give_back;
  } burst_case_t;

  task automatic test_link_burst();
    burst_case_t cases[$];
    burst_case_t item;
    int          voq;
    int          reports;
    int          voqs [$];
    int          small_cells;
    int          large_cells;
    int          capped;
    int          group_cells;
    int          settled;
    small_cells = cells_of(1500);
    large_cells = cells_of(MAX_PKT_BYTES);
    capped      = LINK_BURST_CELLS / small_cells;
    group_cells = int'(group_pool_cells(BUILD));

    cases.push_back('{"cap", 1, SIDE_POOL, '{8, 0}, '{1500, 0}, capped, 1'b0,
                      LINK_POOL_CELLS - capped * small_cells, 1'b0});
    cases.push_back('{"shut", 0, SIDE_POOL, '{2, 0}, '{1500, 0}, 0, 1'b0,
                      LINK_POOL_CELLS - capped * small_cells, 1'b1});
    cases.push_back('{"open", 0, SIDE_POOL, '{0, 0}, '{0, 0}, 2, 1'b1,
                      LINK_POOL_CELLS - 2 * small_cells, 1'b1});
    cases.push_back('{"large", 0, SIDE_POOL, '{1, 2}, '{MAX_PKT_BYTES, 1500}, 1, 1'b0,
                      LINK_POOL_CELLS - large_cells, 1'b0});
    cases.push_back('{"after large", 1, SIDE_POOL, '{0, 0}, '{0, 0}, 0, 1'b0,
                      LINK_POOL_CELLS - large_cells, 1'b1});
    cases.push_back('{"owner", 1, SIDE_POOL, '{0, 0}, '{0, 0}, capped, 1'b0,
                      LINK_POOL_CELLS - capped * small_cells, 1'b1});
    cases.push_back('{"rest", 0, SIDE_POOL, '{0, 0}, '{0, 0}, 2, 1'b1,
                      LINK_POOL_CELLS - 2 * small_cells, 1'b1});
    cases.push_back('{"group", 1, int'(group_pool(0)), '{2 * capped, 0}, '{1500, 0}, 8, 1'b1,
                      group_cells - 8 * small_cells, 1'b1});
    cases.push_back('{"loopback", 1, POOL_LOOPBACK, '{8, 0}, '{1500, 0}, 8, 1'b1,
                      LB_POOL_CELLS - 8 * small_cells, 1'b0});
    cases.push_back('{"loopback short", 1, POOL_LOOPBACK, '{1, 0}, '{1500, 0}, 1, 1'b1,
                      LB_POOL_CELLS - 9 * small_cells, 1'b1});

    seg_stall_pct = 0;
    dev_pool[0]   = POOL_W'(SIDE_POOL);
    dev_pool[1]   = POOL_W'(SIDE_POOL);
    settled       = cycle + 4;
    foreach (cases[index]) begin
      if (failures != 0) break;
      item = cases[index];
      voq  = (item.device == 0) ? 3 * CLASSES : (32 + 5) * CLASSES + 1;

      if (int'(dev_pool[item.device]) != item.pool) begin
        fail($sformatf("link burst case %s: device %0d not placed on pool %0d", item.name, item.device, item.pool));
      end

      // Packets
      voqs.delete();
      voqs.push_back(voq);
      for (int load = 0; load < 2; load++) begin
        if (item.counts[load] > 0) preload(voqs, item.counts[load], item.lengths[load]);
      end

      // One burst, its report and the room it left
      if (cycle < settled) begin
        fail($sformatf("link burst case %s: weak stimulus, burst before the placement settled", item.name));
      end
      reports                  = reports_seen;
      ret_stall_pct[item.pool] = 100;
      queue_burst(voq, 1 << 20);
      wait_bursts(1000);
      if (reports_seen != reports + 1 || int'(last_report.voq) != voq) begin
        fail($sformatf("link burst case %s: no report for VOQ %0d", item.name, voq));
      end else if (int'(last_report.packets) != item.packets || last_report.empty != item.empty ||
                   int'(pool_room[item.pool]) != item.room) begin
        fail($sformatf("link burst case %s: %0d packets, empty %0d, pool %0d room %0d, expected %0d, %0d, %0d",
                       item.name, last_report.packets, last_report.empty, item.pool, pool_room[item.pool],
                       item.packets, item.empty, item.room));
      end

      // A start refused for room claims a free turn
      if (item.packets == 0 &&
          (!pool_owner_valid[item.pool] || int'(pool_owner[item.pool]) != item.device)) begin
        fail($sformatf("link burst case %s: device %0d does not own the turn of pool %0d", item.name,
                       item.device, item.pool));
      end

      // Units back, then the next case's placement
      if (item.give_back) begin
        ret_stall_pct[item.pool] = 0;
        wait_pool_idle(item.pool);
        if (index + 1 < cases.size() && int'(dev_pool[cases[index+1].device]) != cases[index+1].pool) begin
          dev_pool[cases[index+1].device] = POOL_W'(cases[index+1].pool);
          settled = cycle + 4;
        end
      end
    end

    drain();
    final_checks();
    $display("INFO link_burst: a burst of 1,500-byte packets took %0d cells of link pool %0d, %s", capped * small_cells,
             SIDE_POOL, "a 9,216-byte packet went alone, starts below the open room took none");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int    cycles;
    string name;
    if (!$value$plusargs("test=%s", test)) begin
      test = "random";
    end
    while (test.len() > 0 && test[test.len()-1] == " ") begin
      test = test.substr(0, test.len() - 2);
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    name = {"pk_buf_", test};
    if (FULL != 0) begin
      name = {name, "_full"};
    end

    rst_n            = 1'b0;
    reset_request    = 1'b0;
    peer_reset_valid = 1'b0;
    peer_reset_dev   = '0;
    pulse_request    = -1;
    pulses_sent      = 0;
    stale_bursts     = 0;
    cut_bursts       = 0;
    cfg              = '0;
    cfg.pkt_overhead = 8'(OVERHEAD);
    seg_ready        = 1'b1;
    wr               = '0;
    desc             = '0;
    burst            = '0;
    cycle            = 0;
    failures         = 0;
    next_packet_id   = 0;
    first_beat_cycle = -1;
    refusals_total   = 0;
    reports_seen     = 0;
    early_ends       = 0;
    unfit_ends       = 0;
    packets_delivered = 0;
    defaults();
    reset_dut(5);
    wait_init();

    case (test)
      "random":       test_random(cycles);
      "rate_one_voq": test_rate_one_voq();
      "rate_bursts":  test_rate_bursts();
      "race":         test_race(cycles);
      "reset":        test_reset(cycles / 2);
      "peer_reset":   test_peer_reset(cycles);
      "pool":         test_pool(cycles);
      "turn":         test_turn();
      "link_burst":   test_link_burst();
      default:        fail($sformatf("unknown test %s", test));
    endcase

    if (failures == 0) begin
      $display("PASS %s (%0d cycles, %0d packets, %0d descriptors, %0d bursts, %0d beats, %0d peer resets)",
               name, cycle, packets_written, descs_enqueued, bursts_done, beats_seen, pulses_sent);
    end else begin
      $display("FAIL %s: %s", name, first_failure);
    end
    $finish;
  end

endmodule

// =============================================================================
// tb_link.svh : link endpoint, cell stream checker and segmenter
// =============================================================================

// -----------------------------------------------------------------------------
// Link endpoint
// -----------------------------------------------------------------------------

// One end of a link: frame serializer with link-level credits, frame parser
// with CRC check, and the credit frame exchange. The fabric model has one per
// device link, facing the device.
class link_endpoint;
  string  name;
  int     depth_data = 16;
  int     depth_ctrl = 4;
  int     keepalive  = 200;
  int     credit_gap = 8;
  int     my_id      = TB_FE_ID;
  bit     strict     = 1;
  int     ctrl_gap   = 0;         // least cycles between control cell starts
  longint last_ctrl_tx;

  // Transmit queues and counts
  frame_t    q_reach[$];
  frame_t    q_ctrl[$];
  frame_t    ctrl_passed[$];    // control cells sent to the device, for the fabric's credit count
  frame_t    q_data[$];
  bit [7:0]  data_sent;
  bit [7:0]  ctrl_sent;
  bit [7:0]  peer_data_ret;
  bit [7:0]  peer_ctrl_ret;

  // Receive counts
  bit [7:0]  data_rcvd;
  bit [7:0]  ctrl_rcvd;
  bit [7:0]  data_freed;
  bit [7:0]  ctrl_freed;
  bit [7:0]  data_advertised;   // returned counts in the last credit frame sent
  bit [7:0]  ctrl_advertised;
  int        lost_data_pending;
  int        lost_ctrl_pending;
  bit [7:0]  peer_data_sent;
  bit [7:0]  peer_ctrl_sent;

  // Serializer
  frame_t    cur;
  bit        busy;
  int        pos;
  longint    last_credit_tx;
  bit        credit_dirty;

  // Parser
  frame_bits_t rx_buf;
  int        rx_pos;
  int        rx_words;
  frame_t    rx_q[$];
  frame_t    rx_lost_q[$];      // cells dropped here as corrupted
  bit        peer_id_valid;
  bit        peer_id_fresh;     // announced since the link last came up
  int        peer_id;
  int        drop_rx_data;      // next received data cells to drop as corrupted
  int        drop_rx_ctrl;
  int        send_junk;         // words of unknown type to send between frames
  longint    last_credit_rx;

  // Statistics since the last core reset of the device
  longint    st_tx_cells[5];
  longint    st_rx_cells[5];
  longint    st_tx_corrupt_cells;
  longint    st_tx_corrupt_frames;
  longint    st_rx_crc;
  longint    st_rx_malformed;
  longint    st_rx_dropped;
  longint    st_rx_lost_data;
  longint    st_rx_lost_ctrl;
  longint    st_tx_credit;
  longint    st_rx_credit;
  longint    st_tx_junk;
  longint    st_max_wait;       // longest a ready cell waited to start
  longint    st_credit_blocked; // strobes lost with a ready cell and no credit

  function new(string endpoint_name);
    name = endpoint_name;
    clear_stats();
    restart(0);
  endfunction

  function void clear_stats();
    for (int k = 0; k < 5; k++) begin
      st_tx_cells[k] = 0;
      st_rx_cells[k] = 0;
    end
    st_tx_corrupt_cells = 0;
    st_tx_corrupt_frames = 0;
    st_rx_crc = 0;
    st_rx_malformed = 0;
    st_rx_dropped = 0;
    st_rx_lost_data = 0;
    st_rx_lost_ctrl = 0;
    st_tx_credit = 0;
    st_rx_credit = 0;
    st_tx_junk = 0;
    st_max_wait = 0;
    st_credit_blocked = 0;
  endfunction

  // Link came up: every count restarts at zero and nothing is queued
  function void restart(longint now);
    q_reach.delete();
    q_ctrl.delete();
    q_data.delete();
    rx_q.delete();
    rx_lost_q.delete();
    data_sent = 0;
    ctrl_sent = 0;
    peer_data_ret = 0;
    peer_ctrl_ret = 0;
    data_rcvd = 0;
    ctrl_rcvd = 0;
    data_freed = 0;
    ctrl_freed = 0;
    data_advertised = 0;
    ctrl_advertised = 0;
    peer_data_sent = 0;
    peer_ctrl_sent = 0;
    lost_data_pending = 0;
    lost_ctrl_pending = 0;
    busy = 0;
    pos = 0;
    rx_pos = 0;
    credit_dirty = 1;
    last_credit_tx = now - longint'(keepalive);
    peer_id_fresh = 0;
    drop_rx_data = 0;
    drop_rx_ctrl = 0;
    send_junk = 0;
    last_credit_rx = now;
    last_ctrl_tx = now - longint'(ctrl_gap);
  endfunction

  // A reachability or credit frame still queued or being sent at the end of
  // a test is periodic link traffic, not a cell left behind. The fabric
  // replaces a queued reachability frame with each new one, so none piles up.
  function int queued();
    return q_ctrl.size() + q_data.size() +
           ((busy && (cur.kind == FT_DATA || cur.kind == FT_CTRL)) ? 1 : 0);
  endfunction

  function int data_outstanding();
    bit [7:0] n;
    n = data_sent - peer_data_ret;
    return int'(n);
  endfunction

  function int ctrl_outstanding();
    bit [7:0] n;
    n = ctrl_sent - peer_ctrl_ret;
    return int'(n);
  endfunction

  // Cells the peer sent that this side has not freed yet
  function int peer_data_unfreed();
    bit [7:0] n;
    n = peer_data_sent - data_freed;
    return n < 8'd128 ? int'(n) : 0;
  endfunction

  function int peer_ctrl_unfreed();
    bit [7:0] n;
    n = peer_ctrl_sent - ctrl_freed;
    return n < 8'd128 ? int'(n) : 0;
  endfunction

  function void free_data(int n);
    data_freed += 8'(n);
    credit_dirty = 1;
  endfunction

  function void free_ctrl(int n);
    ctrl_freed += 8'(n);
    credit_dirty = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  function frame_t credit_frame();
    frame_t f;
    f.data = '0;
    f.data[7:0]   = 8'(FT_LINK);
    f.data[15:8]  = 8'd1;
    f.data[23:16] = 8'(my_id);
    f.data[39:32] = data_freed;
    f.data[47:40] = data_sent;
    f.data[55:48] = ctrl_freed;
    f.data[63:56] = ctrl_sent;
    f.data = frame_seal(f.data, 1);
    data_advertised = data_freed;
    ctrl_advertised = ctrl_freed;
    f.words = 1;
    f.kind = FT_LINK;
    f.ready = 0;
    f.corrupt = 0;
    return f;
  endfunction

  function bit pick(longint now);
    bit due;
    due = (credit_dirty && now - last_credit_tx >= longint'(credit_gap)) || (now - last_credit_tx >= longint'(keepalive));
    if (due) begin
      cur = credit_frame();
      last_credit_tx = now;
      credit_dirty = 0;
      st_tx_credit++;
    end else if (send_junk > 0) begin
      // One word of an unknown type, which the receiver drops and counts
      send_junk--;
      st_tx_junk++;
      cur.data = '0;
      cur.data[7:0] = 8'hEE;
      cur.data[15:8] = 8'd1;
      cur.data[127:16] = {7{16'hA5C3}};
      cur.words = 1;
      cur.kind = 8'hEE;
      cur.corrupt = 0;
    end else if (q_reach.size() != 0 && q_reach[0].ready <= now) begin
      cur = q_reach.pop_front();
      st_tx_cells[FT_REACH]++;
    end else if (q_ctrl.size() != 0 && q_ctrl[0].ready <= now && ctrl_outstanding() < depth_ctrl &&
                 now - last_ctrl_tx >= longint'(ctrl_gap)) begin
      cur = q_ctrl.pop_front();
      ctrl_passed.push_back(cur);
      last_ctrl_tx = now;
      ctrl_sent++;
      st_tx_cells[FT_CTRL]++;
    end else if (q_data.size() != 0 && q_data[0].ready <= now && data_outstanding() < depth_data) begin
      cur = q_data.pop_front();
      data_sent++;
      st_tx_cells[FT_DATA]++;
      if (now - cur.ready > st_max_wait) st_max_wait = now - cur.ready;
    end else begin
      if ((q_data.size() != 0 && q_data[0].ready <= now) || (q_ctrl.size() != 0 && q_ctrl[0].ready <= now))
        st_credit_blocked++;
      return 0;
    end
    if (cur.corrupt) begin
      st_tx_corrupt_frames++;
      if (cur.kind == FT_DATA || cur.kind == FT_CTRL) st_tx_corrupt_cells++;
    end
    busy = 1;
    pos = 0;
    return 1;
  endfunction

  // One word per strobe. A corrupted frame has one payload bit of word 1
  // flipped, so its framing holds and only the CRC fails.
  function bit tx_word(longint now, bit strobe, output bit [127:0] word);
    word = '0;
    if (!strobe) return 0;
    if (!busy && !pick(now)) return 0;
    word = cur.data[128*pos +: 128];
    if (cur.corrupt && pos == 1) word[8*3] = ~word[8*3];
    pos++;
    if (pos == cur.words) busy = 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------

  function void rx_word(longint now, bit [127:0] word);
    if (rx_pos == 0) begin
      int kind;
      int words;
      kind  = int'(word[7:0]);
      words = int'(word[15:8]);
      if (!frame_length_ok(kind, words)) begin
        st_rx_malformed++;
        if (strict) tb_log::error($sformatf("%s: malformed frame start type=%0d words=%0d word=%032h", name, kind, words, word));
        return;
      end
      rx_words = words;
      rx_buf = '0;
    end
    rx_buf[128*rx_pos +: 128] = word;
    rx_pos++;
    if (rx_pos == rx_words) begin
      rx_pos = 0;
      frame_done(now);
    end
  endfunction

  function void frame_done(longint now);
    frame_t f;
    f.data = rx_buf;
    f.words = rx_words;
    f.kind = int'(rx_buf[7:0]);
    f.ready = now;
    f.corrupt = 0;
    f.seq = 0;
    f.src_dev = 0;
    f.dst_dev = 0;
    if (!frame_crc_ok(f.data, f.words)) begin
      st_rx_crc++;
      if (strict) begin
        tb_log::info($sformatf("%s: frame with a bad CRC:%s", name, hex_frame(f.data, f.words)));
        tb_log::error($sformatf("%s: CRC error on a frame of type %0d and %0d words", name, f.kind, f.words));
      end
      return;
    end
    st_rx_cells[f.kind]++;
    case (f.kind)
      FT_LINK: credit_frame_in(f);
      FT_DATA: begin
        if (drop_rx_data > 0) begin
          drop_rx_data--;
          lost_data_pending++;
          st_rx_dropped++;
          rx_lost_q.push_back(f);
          return;
        end
        // The peer knows only the returns it was told of
        data_rcvd++;
        if (int'(8'(data_rcvd - data_advertised)) > depth_data)
          tb_log::error($sformatf("%s: peer exceeded its %0d data credits", name, depth_data));
        rx_q.push_back(f);
      end
      FT_CTRL: begin
        if (drop_rx_ctrl > 0) begin
          drop_rx_ctrl--;
          lost_ctrl_pending++;
          st_rx_dropped++;
          rx_lost_q.push_back(f);
          return;
        end
        ctrl_rcvd++;
        if (int'(8'(ctrl_rcvd - ctrl_advertised)) > depth_ctrl)
          tb_log::error($sformatf("%s: peer exceeded its %0d control credits", name, depth_ctrl));
        rx_q.push_back(f);
      end
      default: rx_q.push_back(f);
    endcase
  endfunction

  function void credit_frame_in(frame_t f);
    bit [7:0] d_ret;
    bit [7:0] d_snt;
    bit [7:0] c_ret;
    bit [7:0] c_snt;
    bit [7:0] step;
    bit [7:0] limit;
    st_rx_credit++;
    last_credit_rx = f.ready;
    if (f.data[23] != 0 || f.data[31:24] != 0 || f.data[95:64] != 0)
      tb_log::error($sformatf("%s: credit frame with reserved bits set:%s", name, hex_frame(f.data, 1)));
    peer_id = int'(f.data[22:16]);
    peer_id_valid = 1;
    peer_id_fresh = 1;
    d_ret = f.data[39:32];
    d_snt = f.data[47:40];
    c_ret = f.data[55:48];
    c_snt = f.data[63:56];

    // Returned counts never pass what was sent
    step = d_ret - peer_data_ret;
    limit = data_sent - peer_data_ret;
    if (step > limit)
      tb_log::error($sformatf("%s: peer returned %0d data credits with %0d outstanding", name, step, limit));
    else peer_data_ret = d_ret;
    step = c_ret - peer_ctrl_ret;
    limit = ctrl_sent - peer_ctrl_ret;
    if (step > limit)
      tb_log::error($sformatf("%s: peer returned %0d control credits with %0d outstanding", name, step, limit));
    else peer_ctrl_ret = c_ret;

    // A sent count ahead of what arrived marks cells lost on the wire, and
    // only cells this end dropped may be missing. A count behind was taken
    // before the last cells left, which is harmless.
    peer_data_sent = d_snt;
    peer_ctrl_sent = c_snt;
    step = d_snt - data_rcvd;
    if (step != 0 && step < 8'd128) begin
      if (strict && int'(step) > lost_data_pending)
        tb_log::error($sformatf("%s: peer counts %0d data cells sent that never arrived (%0d dropped here)", name, step,
                                lost_data_pending));
      data_rcvd += step;
      free_data(int'(step));
      st_rx_lost_data += longint'(step);
      lost_data_pending -= (int'(step) < lost_data_pending) ? int'(step) : lost_data_pending;
    end
    step = c_snt - ctrl_rcvd;
    if (step != 0 && step < 8'd128) begin
      if (strict && int'(step) > lost_ctrl_pending)
        tb_log::error($sformatf("%s: peer counts %0d control cells sent that never arrived (%0d dropped here)", name,
                                step, lost_ctrl_pending));
      ctrl_rcvd += step;
      free_ctrl(int'(step));
      st_rx_lost_ctrl += longint'(step);
      lost_ctrl_pending -= (int'(step) < lost_ctrl_pending) ? int'(step) : lost_ctrl_pending;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Packet sink
// -----------------------------------------------------------------------------

typedef struct {
  int     src_dev;       // cell source device
  int     dst_dev;       // cell destination device
  int     tc;
  int     len;
  int     port;
  int     src_sysport;
  int     flags;
  longint hash;
} wire_pkt_t;

virtual class pkt_sink;
  pure virtual function void packet(wire_pkt_t p, ref byte unsigned bytes[$]);
  pure virtual function void lost(int src_dev, int dst_dev, int tc, int packets);
endclass

// -----------------------------------------------------------------------------
// Cell stream of one reorder context
// -----------------------------------------------------------------------------

// Puts the data cells of one (source, destination, class) context back in
// sequence order, checks every cell against the cell format and parses the
// packet stream. The fabric model runs one per context on the cells it
// receives from the devices.
class ctx_stream;
  localparam int SEQ_MOD = 1 << 14;
  localparam int SEQ_WIN = 1 << 13;

  string   name;
  int      src_dev;
  int      dst_dev;
  int      tc;
  int      epoch;
  int      next_seq;
  frame_t  pending[int];
  bit      lost_seq[int];
  longint  gap_since;
  int      gap_wait = 2000;
  pkt_sink sink;
  bit      keep_bytes;

  // The packet index restarts at 0 in the first session that starts after a
  // core reset of either device, and runs on across every other session
  // change. Cells of a session older than the reset can still change the
  // epoch after it, so the reset arms the restart only once the next Sync
  // ack of the pair has passed.
  bit      fresh;
  bit      index_reset_seen;
  bit      index_restart;

  // Parser
  bit          synced;
  int          hdr_got;
  bit [63:0]   hdr;
  int          remaining;
  bit [15:0]   pkt_count;
  wire_pkt_t   cur;
  byte unsigned cur_bytes[$];

  // Statistics
  longint  st_cells;
  longint  st_packets;
  longint  st_skipped_cells;
  longint  st_lost_packets;
  bit      partial_lost;

  function new(string stream_name, int src, int dst, int cls, pkt_sink packet_sink, bit keep);
    name = stream_name;
    src_dev = src;
    dst_dev = dst;
    tc = cls;
    sink = packet_sink;
    keep_bytes = keep;
    st_cells = 0;
    st_packets = 0;
    st_skipped_cells = 0;
    st_lost_packets = 0;
    index_reset_seen = 0;
    index_restart = 0;
    restart(0);
    fresh = 1;
  endfunction

  // A new session restarts the sequence numbers. Unless the packet index
  // restarts too, the packet in progress is lost, and the first header of
  // the new session counts the packets that the ended one lost.
  function void restart(int new_epoch);
    epoch = new_epoch;
    next_seq = 0;
    pending.delete();
    lost_seq.delete();
    gap_since = -1;
    if (index_restart || fresh) begin
      synced = 1;
      pkt_count = 0;
      partial_lost = 0;
      index_restart = 0;
    end else begin
      if (synced && (hdr_got != 0 || remaining != 0)) partial_lost = 1;
      synced = 0;
    end
    hdr_got = 0;
    remaining = 0;
    cur_bytes.delete();
  endfunction

  function void device_reset();
    index_reset_seen = 1;
  endfunction

  function void session_started();
    if (index_reset_seen) index_restart = 1;
    index_reset_seen = 0;
  endfunction

  function int ahead(int seq);
    return (seq - next_seq + SEQ_MOD) % SEQ_MOD;
  endfunction

  function void add(frame_t f, longint now);
    int seq;
    seq = hdr_seq(f.data);
    if (hdr_epoch(f.data) != epoch) begin
      if (st_cells != 0 || pending.size() != 0)
        tb_log::note($sformatf("%s: epoch %0d to %0d, stream restarts", name, epoch, hdr_epoch(f.data)));
      restart(hdr_epoch(f.data));
    end
    // A new stream starts at index 0 in the session of its first cell
    if (fresh) index_restart = 0;
    fresh = 0;
    if (ahead(seq) >= SEQ_WIN) begin
      tb_log::error($sformatf("%s: cell seq %0d behind the stream at %0d (duplicate or reordered on one link)", name,
                              seq, next_seq));
      return;
    end
    if (pending.exists(seq)) begin
      tb_log::error($sformatf("%s: cell seq %0d sent twice", name, seq));
      return;
    end
    pending[seq] = f;
    drain(now);
  endfunction

  // A cell known to be lost on the wire lets the stream move on at once
  function void mark_lost(int seq, longint now);
    lost_seq[seq] = 1;
    drain(now);
  endfunction

  function void drain(longint now);
    forever begin
      if (pending.exists(next_seq)) begin
        frame_t f;
        f = pending[next_seq];
        pending.delete(next_seq);
        parse(f);
        next_seq = (next_seq + 1) % SEQ_MOD;
        gap_since = -1;
      end else if (lost_seq.exists(next_seq)) begin
        lost_seq.delete(next_seq);
        skip_one();
      end else begin
        break;
      end
    end
    if (pending.size() != 0 && gap_since < 0) gap_since = now;
  endfunction

  // Cells the device discarded never reach the fabric, so a gap that stays
  // open is skipped after gap_wait cycles
  function void poll(longint now);
    int best;
    int best_ahead;
    if (pending.size() == 0 || gap_since < 0 || now - gap_since < longint'(gap_wait)) return;
    best = -1;
    best_ahead = SEQ_MOD;
    foreach (pending[s]) begin
      if (ahead(s) < best_ahead) begin
        best_ahead = ahead(s);
        best = s;
      end
    end
    while (next_seq != best) skip_one();
    gap_since = -1;
    drain(now);
  endfunction

  // The packet in progress is lost with the cell. Whole packets skipped
  // after it are counted from the packet index once the stream resumes.
  function void skip_one();
    st_skipped_cells++;
    if (synced && (hdr_got != 0 || remaining != 0)) partial_lost = 1;
    synced = 0;
    hdr_got = 0;
    remaining = 0;
    cur_bytes.delete();
    next_seq = (next_seq + 1) % SEQ_MOD;
  endfunction

  function void parse(frame_t f);
    int payload;
    int words;
    int max_payload;
    int first;
    int start;
    int expect_first;
    bit [15:0] expect_index;
    string where;

    st_cells++;
    where = $sformatf("%s seq %0d", name, hdr_seq(f.data));
    payload = hdr_payload(f.data);
    words = f.words;
    max_payload = 16 * words - 20;

    // Format of the cell itself
    if (payload == 0 || payload > max_payload)
      tb_log::error($sformatf("%s: payload bytes %0d in a %0d-word cell", where, payload, words));
    if (words != ((payload + 20 + 15) / 16 < 4 ? 4 : (payload + 20 + 15) / 16))
      tb_log::error($sformatf("%s: %0d words for %0d payload bytes", where, words, payload));
    if (payload < TB_CELL_PAYLOAD && (hdr_flags(f.data) & 1) == 0)
      tb_log::error($sformatf("%s: cell of %0d payload bytes without the burst-end flag", where, payload));
    if ((hdr_flags(f.data) & 8'hFE) != 0 || f.data[127:96] != 0 || f.data[23] || f.data[31] || f.data[39:35] != 0)
      tb_log::error($sformatf("%s: reserved header bits set:%s", where, hex_frame(f.data, 1)));
    for (int k = 16 + payload; k < 16 * words - 4; k++) begin
      if (frame_byte(f.data, k) != 0) begin
        tb_log::error($sformatf("%s: padding byte %0d is %02x", where, k, frame_byte(f.data, k)));
        break;
      end
    end

    // Packet stream
    first = hdr_first(f.data);
    start = 0;
    if (!synced) begin
      if (first == 8'hFF) return;
      if (first >= payload) begin
        tb_log::error($sformatf("%s: first offset %0d past %0d payload bytes", where, first, payload));
        return;
      end
      start = first;
      begin
        bit [15:0] skipped;
        skipped = 16'(hdr_pkt_index(f.data)) - pkt_count;
        if (skipped >= 16'h8000)
          tb_log::error($sformatf("%s: packet index %0d behind the stream at %0d", where, hdr_pkt_index(f.data),
                                  pkt_count));
        else if (partial_lost || skipped != 0) begin
          st_lost_packets += longint'(skipped) + (partial_lost ? 1 : 0);
          sink.lost(src_dev, dst_dev, tc, int'(skipped) + (partial_lost ? 1 : 0));
        end
        partial_lost = 0;
      end
      pkt_count = 16'(hdr_pkt_index(f.data));
      synced = 1;
      hdr_got = 0;
      remaining = 0;
    end else begin
      expect_index = pkt_count;
      if (hdr_pkt_index(f.data) != int'(expect_index))
        tb_log::error($sformatf("%s: packet index %0d, expected %0d", where, hdr_pkt_index(f.data), expect_index));
    end
    expect_first = (start != 0) ? start : 8'hFF;
    for (int i = start; i < payload; i++) begin
      if (remaining == 0 && hdr_got == 0 && expect_first == 8'hFF) expect_first = i;
      consume(frame_byte(f.data, 16 + i), where);
    end
    if (first != expect_first)
      tb_log::error($sformatf("%s: first offset %0d, expected %0d", where, first, expect_first));
    if (payload < TB_CELL_PAYLOAD && (hdr_got != 0 || remaining != 0))
      tb_log::error($sformatf("%s: short cell ends inside a packet", where));
  endfunction

  function void consume(int b, string where);
    if (remaining > 0) begin
      cur.hash = fnv_byte(cur.hash, b);
      if (keep_bytes) cur_bytes.push_back(8'(b));
      remaining--;
      if (remaining == 0) packet_done();
      return;
    end
    if (hdr_got == 0) pkt_count++;
    hdr[8*hdr_got +: 8] = 8'(b);
    hdr_got++;
    if (hdr_got == 8) begin
      hdr_got = 0;
      header_done(where);
    end
  endfunction

  function void header_done(string where);
    cur.src_dev = src_dev;
    cur.dst_dev = dst_dev;
    cur.tc = tc;
    cur.len = int'(hdr[13:0]);
    cur.port = int'(hdr[20:16]);
    cur.src_sysport = int'(hdr[35:24]);
    cur.flags = int'(hdr[47:40]);
    cur.hash = FNV_BASIS;
    cur_bytes.delete();
    if (hdr[15:14] != 0 || hdr[23:21] != 0 || hdr[39:36] != 0 || hdr[47:41] != 0 || hdr[63:48] != 0)
      tb_log::error($sformatf("%s: packet header with reserved bits set %016h", where, hdr));
    if (cur.len < 1 || cur.len > TB_MAX_PKT) begin
      tb_log::error($sformatf("%s: packet header length %0d", where, cur.len));
      synced = 0;
      return;
    end
    if ((cur.src_sysport >> 5) != src_dev)
      tb_log::error($sformatf("%s: packet source system port %03x is not on device %0d", where, cur.src_sysport, src_dev));
    remaining = cur.len;
  endfunction

  function void packet_done();
    st_packets++;
    sink.packet(cur, cur_bytes);
    cur_bytes.delete();
  endfunction
endclass

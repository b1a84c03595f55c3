// =============================================================================
// tb_seg_model.sv : reference model of the cell packing
// =============================================================================

package tb_seg_model_pkg;
  import pk_pkg::*;

  localparam int unsigned MODEL_CTXS = MAX_DEVICES * CLASSES;

  // Keeps, per context, the byte stream that pk_seg must pack, and checks
  // every cell against it. Cell boundaries depend on timing, so the model
  // checks the rules instead: payload equal to the stream, headers located,
  // short cells only at burst ends, sequence numbers in order.
  class seg_model;
    string           name;
    byte unsigned    stream    [MODEL_CTXS] [$];
    longint unsigned base      [MODEL_CTXS];
    longint unsigned hdr_at    [MODEL_CTXS] [$];
    int unsigned     hdr_passed[MODEL_CTXS];
    longint unsigned burst_at  [MODEL_CTXS] [$];
    int unsigned     seq       [MODEL_CTXS];
    int unsigned     cells;

    function new(string model_name);
      name  = model_name;
      cells = 0;
      for (int c = 0; c < MODEL_CTXS; c++) begin
        base[c]       = 0;
        hdr_passed[c] = 0;
        seq[c]        = 0;
      end
    endfunction

    static function int context_of(logic [DEV_W-1:0] dev, logic [TC_W-1:0] tc);
      return int'(dev) * CLASSES + int'(tc);
    endfunction

    // Record one beat that pk_seg accepted
    function void add_beat(seg_beat_t beat, logic [DEV_W-1:0] own_dev);
      int       c;
      pkt_hdr_t hdr;
      c = context_of(beat.dst_dev, beat.tc);
      if (beat.sop) begin
        hdr             = '0;
        hdr.length      = beat.length;
        hdr.egr_port    = beat.dst_port;
        hdr.src_sysport = {own_dev, beat.src_port};
        hdr.flags       = beat.mc ? PKT_FLAG_MC : 8'h00;
        hdr_at[c].push_back(base[c] + longint'(stream[c].size()));
        for (int b = 0; b < PKT_HDR_BYTES; b++) begin
          stream[c].push_back(hdr[8*b+:8]);
        end
      end
      for (int b = 0; b < int'(beat.bytes); b++) begin
        stream[c].push_back(beat.data[8*b+:8]);
      end
      if (beat.burst_end) begin
        burst_at[c].push_back(base[c] + longint'(stream[c].size()));
      end
    endfunction

    // Check one cell that pk_seg cell; returns an empty string when right
    function string check_cell(cell_t sent, logic [DEV_W-1:0] own_dev, logic [EPOCH_W-1:0] epoch);
      cell_hdr_t       hdr;
      int              c;
      int              payload;
      int              words;
      longint unsigned cell_end;
      int              first;
      int unsigned     index;
      bit              at_burst_end;
      hdr     = sent.data[WORD_W-1:0];
      c       = context_of(hdr.dst_dev, hdr.tc);
      payload = int'(hdr.payload_bytes);
      words   = (payload + CELL_HDR_BYTES + CRC_BYTES + WORD_BYTES - 1) / WORD_BYTES;
      if (words < CELL_MIN_WORDS) words = CELL_MIN_WORDS;
      if (hdr.cell_type != CELL_DATA) return "cell type is not data";
      if (hdr.src_dev != own_dev) return "wrong source device";
      if (sent.dst_dev != hdr.dst_dev) return "channel device differs from the header";
      if (hdr.epoch != epoch) return "wrong epoch";
      if (payload < 1 || payload > CELL_MAX_PAYLOAD) return $sformatf("payload %0d out of range", payload);
      if (int'(hdr.words) != words || int'(sent.words) != words)
        return $sformatf("words %0d for payload %0d", hdr.words, payload);
      if (int'(hdr.seq) != int'(seq[c])) return $sformatf("context %0d seq %0d, expected %0d", c, hdr.seq, seq[c]);
      if (stream[c].size() < payload)
        return $sformatf("context %0d: %0d payload bytes, stream holds %0d", c, payload, stream[c].size());
      for (int b = 0; b < payload; b++) begin
        byte unsigned expect_byte;
        expect_byte = stream[c].pop_front();
        if (sent.data[8*(CELL_HDR_BYTES+b)+:8] != expect_byte) begin
          return $sformatf(
            "context %0d seq %0d payload byte %0d is %02x, expected %02x",
            c,
            hdr.seq,
            b,
            sent.data[8*(CELL_HDR_BYTES+b)+:8],
            expect_byte
          );
        end
      end
      for (int b = CELL_HDR_BYTES + payload; b < CELL_W / 8; b++) begin
        if (sent.data[8*b+:8] != 8'h00) return $sformatf("pad byte %0d not zero", b);
      end
      if (hdr.reserved != '0 || hdr.reserved_tc != '0 || hdr.reserved_src || hdr.reserved_dst) begin
        return "reserved header bits set";
      end

      // First packet header and packet index
      cell_end = base[c] + longint'(payload);
      first    = int'(NO_FIRST_HEADER);
      index    = hdr_passed[c];
      if (hdr_at[c].size() > 0 && hdr_at[c][0] < cell_end) begin
        first = int'(hdr_at[c][0] - base[c]);
      end
      while (hdr_at[c].size() > 0 && hdr_at[c][0] < cell_end) begin
        void'(hdr_at[c].pop_front());
        hdr_passed[c]++;
      end
      if (int'(hdr.first_offset) != first) return $sformatf("first offset %0d, expected %0d", hdr.first_offset, first);
      if (hdr.pkt_index != index[PKT_INDEX_W-1:0])
        return $sformatf("packet index %0d, expected %0d", hdr.pkt_index, index[PKT_INDEX_W-1:0]);

      // Burst ends inside the cell were followed by the same context
      while (burst_at[c].size() > 0 && burst_at[c][0] < cell_end) begin
        void'(burst_at[c].pop_front());
      end
      at_burst_end = burst_at[c].size() > 0 && burst_at[c][0] == cell_end;
      if (payload < CELL_MAX_PAYLOAD && !at_burst_end) return "short cell not at a burst end";
      if (hdr.flags == CELL_FLAG_BURST_END) begin
        if (!at_burst_end) return "burst end flag inside a burst";
        void'(burst_at[c].pop_front());
      end else if (hdr.flags != 8'h00) begin
        return "unknown cell flags";
      end

      base[c] = cell_end;
      seq[c]  = (seq[c] + 1) % (1 << SEQ_W);
      cells++;
      return "";
    endfunction

    // A peer reset restarts the sequence numbers and packet index
    function void reset_device(logic [DEV_W-1:0] dev);
      for (int tc = 0; tc < CLASSES; tc++) begin
        seq[context_of(dev, TC_W'(tc))]        = 0;
        hdr_passed[context_of(dev, TC_W'(tc))] = 0;
      end
    endfunction

    function int unsigned pending_bytes();
      int unsigned total;
      total = 0;
      for (int c = 0; c < MODEL_CTXS; c++) total += stream[c].size();
      return total;
    endfunction
  endclass

endpackage

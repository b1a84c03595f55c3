// =============================================================================
// tb_stub_pkg.sv : behavioural device for the testbench self-test
// =============================================================================

// A plain behavioural device with the pk_fic ports, used only to check the
// testbench before and apart from the RTL. It keeps its registers and mapping
// in the reference model under its own index, packs each packet into cells of
// its own burst, sprays them round-robin over the links that reach the
// destination, and reassembles in sequence order. It has no end-to-end
// credits, admission or control cells.
package tb_stub_pkg;
  import tb_pkg::*;

  localparam int STUB_MODEL_BASE = 8;
  localparam int RSV_HEADROOM    = 35;

  class stub_egr_pkt;
    byte unsigned bytes[$];
    int           port;
    int           tc;
    int           src_sysport;
  endclass

  class stub_device extends pkt_sink;
    static int    instances = 0;
    int           model;
    int           links;
    tb_rng        rng;
    longint       now;
    bit           in_reset;

    // Reserved minimums, kept the way the table owner keeps them
    int           buf_pages;
    int           rsv_slots;
    int           minimum[int];

    // Counters and status
    int           counters[int];
    int           irq_status;
    longint       configured_at;

    // Ingress
    byte unsigned ing_bytes[$];
    bit [32:0]    ing_tuser;
    bit           ing_active;

    // Segmentation
    int           seq[int];
    int           pkt_index[int];
    int           spray_next;

    // Links
    link_endpoint ep[];
    bit [127:0]   reach[];
    bit           up_prev[];
    bit           tx_pending[];
    bit [127:0]   tx_word[];

    // Reassembly and egress
    ctx_stream    streams[int];
    stub_egr_pkt  egr_q[$];
    stub_egr_pkt  egr_cur;
    int           egr_beat;

    // Outputs
    bit           ing_tready;
    bit           egr_tvalid;
    bit [1023:0]  egr_tdata;
    bit [127:0]   egr_tkeep;
    bit           egr_tlast;
    bit [19:0]    egr_tuser;

    // Fault injected on purpose to show that the testbench catches it
    string        fault;
    int           fault_tick;

    function new(int link_count);
      if (!$value$plusargs("stub_fault=%s", fault)) fault = "";
      fault_tick = 0;
      model = STUB_MODEL_BASE + instances;
      instances++;
      links = link_count;
      rng = new(40 + model);
      ep = new[links];
      reach = new[links];
      up_prev = new[links];
      tx_pending = new[links];
      tx_word = new[links];
      for (int l = 0; l < links; l++) ep[l] = new($sformatf("stub %0d link %0d", model, l));
      reset();
    endfunction

    function void reset();
      pkm_dpi_core_reset(model);
      counters.delete();
      minimum.delete();
      irq_status = 0;
      configured_at = -1;
      ing_bytes.delete();
      ing_active = 0;
      seq.delete();
      pkt_index.delete();
      spray_next = 0;
      streams.delete();
      egr_q.delete();
      egr_cur = null;
      for (int l = 0; l < links; l++) begin
        ep[l].restart(now);
        ep[l].strict = 0;
        reach[l] = '0;
        up_prev[l] = 0;
        tx_pending[l] = 0;
        tx_word[l] = '0;
      end
      ing_tready = 0;
      egr_tvalid = 0;
    endfunction

    function int dev_id();
      return pkm_dpi_reg(model, 'h0010) & 'h7F;
    endfunction

    function void count(int addr, int n = 1);
      if (!counters.exists(addr)) counters[addr] = 0;
      counters[addr] += n;
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------

    // A larger minimum needs shared free pages for the increase, plus the
    // 35-page headroom for a new slot, and a new slot needs a free one. The
    // stub holds no pages, so every page outside the set-asides is free.
    function bit voq_min_kept(int entry, int pages);
      int old;
      int increase;
      int shared_free;
      old = minimum.exists(entry) ? minimum[entry] : 0;
      if (pages <= old) return 1;
      increase = old > 0 ? pages - old : pages + RSV_HEADROOM;
      if (old == 0 && minimum.num() >= rsv_slots) return 0;
      shared_free = buf_pages;
      foreach (minimum[e]) shared_free -= minimum[e] + RSV_HEADROOM;
      return increase <= shared_free;
    endfunction

    function bit apb_write(int addr, int data, int strb);
      if (in_reset || !pkm_dpi_addr_listed(addr)) return 0;

      // Table write to VOQ_MIN
      if (addr == R_TBL_CMD && data == 2 && ((pkm_dpi_reg(model, R_TBL_ADDR) >> 16) & 'hF) == TBL_VOQ_MIN) begin
        int entry;
        int pages;
        entry = pkm_dpi_reg(model, R_TBL_ADDR) & 'hFFFF;
        pages = pkm_dpi_reg(model, R_TBL_WDATA) & 'h7FFF;
        if (!voq_min_kept(entry, pages)) begin
          pkm_dpi_table_refused(model);
          return 0;
        end
        if (pages == 0) minimum.delete(entry);
        else minimum[entry] = pages;
      end

      pkm_dpi_apb_write(model, addr, data, strb);
      if (addr == 'h0400) irq_status &= ~data;
      if (addr == 'h0010) configured_at = now;
      if (addr == 'h0020)
        for (int l = 0; l < links; l++) begin
          ep[l].depth_data = pkm_dpi_reg(model, 'h0020) & 'hFF;
          ep[l].depth_ctrl = (pkm_dpi_reg(model, 'h0020) >> 8) & 'hFF;
        end
      return 1;
    endfunction

    function bit apb_read(int addr, output int data);
      int value;
      data = 0;
      if (in_reset || !pkm_dpi_addr_listed(addr)) return 0;
      if (pkm_dpi_expect_read(model, addr, value)) data = value;
      else if (addr == 'h0410 || addr == 'h0414 || addr == 'h0418) data = 1024;
      else if (addr == 'h041C) begin
        for (int l = 0; l < links; l++) if (up_prev[l]) data |= 1 << l;
      end else if (addr >= 'h0420 && addr < 'h0430) begin
        if (configured_at >= 0 && now - configured_at > 300) data = pkm_dpi_reg(model, addr - 'h0420 + 'h0050);
      end else if (addr == 'h0400) data = irq_status;
      else if (counters.exists(addr)) data = counters[addr];
      return 1;
    endfunction

    // -------------------------------------------------------------------------
    // Cycle
    // -------------------------------------------------------------------------

    function void tick(bit rst_n, bit ing_tvalid, bit [1023:0] ing_tdata, bit [127:0] ing_tkeep, bit ing_tlast,
                       bit [32:0] tuser, bit egr_tready, bit [31:0] xoff, bit [11:0] tx_ready, bit [11:0] link_up,
                       bit [11:0] rx_valid, bit [11:0][127:0] rx_data);
      now++;
      if (!rst_n) begin
        if (!in_reset) reset();
        in_reset = 1;
        return;
      end
      in_reset = 0;

      // Host ingress
      if (ing_tvalid && ing_tready) begin
        int n;
        if (!ing_active) begin
          ing_active = 1;
          ing_tuser = tuser;
          ing_bytes.delete();
        end
        n = $countones(ing_tkeep);
        for (int k = 0; k < n; k++) ing_bytes.push_back(ing_tdata[8*k +: 8]);
        if (ing_tlast) begin
          ing_active = 0;
          admit();
        end
      end
      ing_tready = rng.chance(900);

      // Links
      for (int l = 0; l < links; l++) begin
        if (link_up[l] && !up_prev[l]) begin
          ep[l].restart(now);
          if (fault == "overrun") ep[l].depth_data = 64;
          ep[l].my_id = dev_id();
          tx_pending[l] = 0;
        end
        if (!link_up[l] && up_prev[l]) begin
          count('h1140 + 4 * l, ep[l].q_data.size());
          ep[l].restart(now);
          tx_pending[l] = 0;
          reach[l] = '0;
        end
        up_prev[l] = link_up[l];
        if (!link_up[l]) continue;
        ep[l].my_id = dev_id();
        if (rx_valid[l]) begin
          ep[l].rx_word(now, rx_data[l]);
          while (ep[l].rx_q.size() != 0) receive(l, ep[l].rx_q.pop_front());
        end
        if (tx_pending[l] && tx_ready[l]) tx_pending[l] = 0;
        if (!tx_pending[l]) begin
          int sent_before;
          bit [127:0] word;
          sent_before = int'(ep[l].st_tx_cells[FT_DATA] + ep[l].st_tx_cells[FT_CTRL]);
          tx_pending[l] = ep[l].tx_word(now, 1, word);
          tx_word[l] = word;
          if (int'(ep[l].st_tx_cells[FT_DATA] + ep[l].st_tx_cells[FT_CTRL]) != sent_before) count('h1100 + 4 * l);
        end
      end
      foreach (streams[k]) if (now % 64 == 0) streams[k].poll(now);

      egress(egr_tready, xoff);
    endfunction

    // -------------------------------------------------------------------------
    // Ingress and segmentation
    // -------------------------------------------------------------------------

    function void admit();
      int outcome;
      int count_out;
      int dst;
      int port;
      int tc;
      int src_sysport;
      int voq;
      int len;
      len = ing_bytes.size();
      outcome = pkm_dpi_predict(model, longint'(ing_tuser), len, count_out);
      if (outcome == PKM_DROP_UNMAPPED) begin
        count('h1004);
        return;
      end
      if (outcome == PKM_DROP_OVERSIZE) begin
        count('h1010);
        return;
      end
      if (outcome != PKM_DELIVER || count_out == 0) return;
      count('h1000);
      count('h1020);
      pkm_dpi_replica(0, dst, port, tc, src_sysport, voq);
      segment(dst, tc, port, src_sysport);
    endfunction

    // Each packet is a burst of its own: header and bytes cut into cells, the
    // last one closed
    function void segment(int dst, int tc, int port, int src_sysport);
      byte unsigned stream[$];
      int key;
      int len;
      int offset;
      len = ing_bytes.size();
      stream.push_back(8'(len));
      stream.push_back(8'(len >> 8));
      stream.push_back(8'(port));
      stream.push_back(8'(src_sysport));
      stream.push_back(8'(src_sysport >> 8));
      stream.push_back(8'd0);
      stream.push_back(8'd0);
      stream.push_back(8'd0);
      foreach (ing_bytes[i]) stream.push_back(ing_bytes[i]);
      key = (dst << 3) | tc;
      if (!seq.exists(key)) begin
        seq[key] = 0;
        pkt_index[key] = 0;
      end
      offset = 0;
      while (offset < stream.size()) begin
        frame_t f;
        int payload;
        int words;
        payload = stream.size() - offset;
        if (payload > TB_CELL_PAYLOAD) payload = TB_CELL_PAYLOAD;
        words = (payload + 20 + 15) / 16;
        if (words < 4) words = 4;
        f.data = '0;
        f.data[7:0] = 8'(FT_DATA);
        f.data[15:8] = 8'(words);
        f.data[22:16] = 7'(dev_id());
        f.data[30:24] = 7'(dst);
        f.data[34:32] = 3'(tc);
        f.data[53:40] = 14'(seq[key]);
        f.data[63:56] = (offset == 0) ? 8'd0 : 8'hFF;
        f.data[79:64] = 16'(pkt_index[key] + ((offset == 0) ? 0 : 1));
        f.data[87:80] = (offset + payload == stream.size()) ? 8'd1 : 8'd0;
        f.data[95:88] = 8'(payload);
        for (int i = 0; i < payload; i++) f.data[8*(16+i) +: 8] = stream[offset + i];
        if (fault == "first_offset" && offset != 0 && (seq[key] % 50) == 7) f.data[63:56] = 8'd0;
        f.data = frame_seal(f.data, words);
        if (fault == "crc" && (seq[key] % 300) == 11) f.data[8*(16*words-1) +: 8] ^= 8'h10;
        f.words = words;
        f.kind = FT_DATA;
        f.ready = now;
        f.corrupt = 0;
        seq[key] = (seq[key] + 1) % (1 << 14);
        offset += payload;
        count('h1050);
        spray(dst, f);
      end
      pkt_index[key] = (pkt_index[key] + 1) % (1 << 16);
    endfunction

    function void spray(int dst, frame_t f);
      if (dst == dev_id()) begin
        deliver_cell(f);
        return;
      end
      for (int i = 0; i < links; i++) begin
        int l;
        l = (spray_next + i) % links;
        if (up_prev[l] && reach[l][dst]) begin
          ep[l].q_data.push_back(f);
          spray_next = (l + 1) % links;
          return;
        end
      end
      count('h1060);
    endfunction

    // -------------------------------------------------------------------------
    // Receive and reassembly
    // -------------------------------------------------------------------------

    function void receive(int l, frame_t f);
      case (f.kind)
        FT_REACH: reach[l] = f.data[255:128];
        FT_DATA: begin
          ep[l].free_data(1);
          count('h1180 + 4 * l);
          deliver_cell(f);
        end
        FT_CTRL: begin
          ep[l].free_ctrl(1);
          count('h1180 + 4 * l);
        end
        default: ;
      endcase
      counters['h11C0 + 4 * l] = int'(ep[l].st_rx_crc);
      counters['h1240 + 4 * l] = int'(ep[l].st_rx_lost_data + ep[l].st_rx_lost_ctrl);
      if (ep[l].st_rx_crc != 0) irq_status |= 1 << 3;
    endfunction

    function void deliver_cell(frame_t f);
      int key;
      key = (hdr_src(f.data) << 3) | hdr_tc(f.data);
      if (!streams.exists(key))
        streams[key] = new($sformatf("stub %0d context %0d", model, key), hdr_src(f.data), hdr_dst(f.data),
                           hdr_tc(f.data), this, 1);
      streams[key].gap_wait = 3000;
      streams[key].add(f, now);
    endfunction

    virtual function void packet(wire_pkt_t p, ref byte unsigned bytes[$]);
      stub_egr_pkt e;
      e = new();
      e.bytes = bytes;
      e.port = p.port;
      e.tc = p.tc;
      e.src_sysport = p.src_sysport;
      count('h107C);
      fault_tick++;
      if (fault != "" && fault_tick % 150 == 75) begin
        case (fault)
          "dup": egr_q.push_back(e);
          "drop": return;
          "corrupt": e.bytes[e.bytes.size() / 2] ^= 8'h01;
          "misroute": e.port ^= 1;
          default: ;
        endcase
      end
      if (fault == "swap") begin
        foreach (egr_q[i]) begin
          if (egr_q[i].port == e.port && egr_q[i].tc == e.tc && egr_q[i].src_sysport == e.src_sysport) begin
            egr_q.insert(i, e);
            return;
          end
        end
      end
      egr_q.push_back(e);
    endfunction

    virtual function void lost(int src_dev, int dst_dev, int tc, int packets);
      count('h1080 + 4 * tc, packets);
      irq_status |= 1 << 4;
    endfunction

    // -------------------------------------------------------------------------
    // Egress
    // -------------------------------------------------------------------------

    function void egress(bit tready, bit [31:0] xoff);
      if (egr_tvalid && tready) begin
        egr_beat++;
        if (egr_tlast) begin
          egr_cur = null;
          count('h10D0);
        end
      end else if (egr_tvalid) begin
        return;
      end
      egr_tvalid = 0;
      if (egr_cur == null) begin
        foreach (egr_q[i]) begin
          if (!xoff[egr_q[i].port]) begin
            egr_cur = egr_q[i];
            egr_q.delete(i);
            egr_beat = 0;
            break;
          end
        end
      end
      if (egr_cur == null) return;
      begin
        int first;
        int n;
        first = egr_beat * 128;
        n = egr_cur.bytes.size() - first;
        if (n > 128) n = 128;
        egr_tdata = '0;
        for (int k = 0; k < n; k++) egr_tdata[8*k +: 8] = egr_cur.bytes[first + k];
        egr_tkeep = (n == 128) ? '1 : (128'(1) << n) - 128'(1);
        egr_tlast = first + n >= egr_cur.bytes.size();
        egr_tuser = {12'(egr_cur.src_sysport), 3'(egr_cur.tc), 5'(egr_cur.port)};
        egr_tvalid = 1;
      end
    endfunction
  endclass
endpackage

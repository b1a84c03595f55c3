// =============================================================================
// tb_mesh.svh : direct link model between two mesh devices
// =============================================================================

// A word in flight on one link direction. The last word of a frame carries
// the frame, so the books follow it to the far end or into a link failure.
typedef struct {
  bit [127:0] word;
  longint     due;
  int         kind;
  frame_t     frame;
} mesh_word_t;

// Frame parser of one link direction, fed with the words a device sends
class mesh_parser;
  string       name;
  frame_bits_t buf_bits;
  int          pos;
  int          words;

  function new(string parser_name);
    name = parser_name;
    restart();
  endfunction

  function void restart();
    pos = 0;
    words = 0;
  endfunction

  function bit mid_frame();
    return pos != 0;
  endfunction

  // Returns 1 with the frame when its last word has passed
  function bit push(bit [127:0] word, output frame_t f);
    f.data = '0;
    f.words = 0;
    f.kind = 0;
    f.ready = 0;
    f.corrupt = 0;
    f.seq = 0;
    f.src_dev = 0;
    f.dst_dev = 0;
    if (pos == 0) begin
      int kind;
      kind = int'(word[7:0]);
      words = int'(word[15:8]);
      if (kind == FT_REACH || !frame_length_ok(kind, words)) begin
        tb_log::error($sformatf("%s: frame start type=%0d words=%0d word=%032h", name, kind, words, word));
        return 0;
      end
      buf_bits = '0;
    end
    buf_bits[128*pos +: 128] = word;
    pos++;
    if (pos != words) return 0;
    pos = 0;
    f.data = buf_bits;
    f.words = words;
    f.kind = int'(buf_bits[7:0]);
    if (!frame_crc_ok(f.data, f.words)) begin
      tb_log::info($sformatf("%s: frame with a bad CRC:%s", name, hex_frame(f.data, f.words)));
      tb_log::error($sformatf("%s: CRC error on a frame of type %0d and %0d words", name, f.kind, f.words));
      return 0;
    end
    return 1;
  endfunction
endclass

// Link l of device 0 is wired to link l of device 1, which is the mesh
// group of the reduced build. Each direction has its own fixed delay (the
// skew of set_skew), so words keep their order on a link. Link status is
// common to both ends: a failed link or a device in core reset drops both
// ends and every word in flight, as a PCS losing lock would.
class mesh_model extends fabric_model;
  int          base_delay = 8;

  mesh_word_t  in_flight[TB_DEVS][TB_LINKS][$];      // from device d on link l
  mesh_parser  txp[TB_DEVS][TB_LINKS];

  // Link-level counts since the link came up, by sending device
  bit [7:0]    data_sent[TB_DEVS][TB_LINKS];
  bit [7:0]    ctrl_sent[TB_DEVS][TB_LINKS];
  bit [7:0]    data_ret[TB_DEVS][TB_LINKS];     // returned by the peer, as delivered
  bit [7:0]    ctrl_ret[TB_DEVS][TB_LINKS];
  bit [7:0]    data_in[TB_DEVS][TB_LINKS];      // cells delivered to device d
  bit [7:0]    ctrl_in[TB_DEVS][TB_LINKS];
  longint      last_credit_tx[TB_DEVS][TB_LINKS];

  // Cells out of and into each device since its core reset
  longint      cells_out[TB_DEVS][TB_LINKS];
  longint      cells_in[TB_DEVS][TB_LINKS];
  longint      cells_in_flight_lost;

  function new(scoreboard board);
    super.new(board);
    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++) begin
        txp[d][l] = new($sformatf("device %0d link %0d", d, l));
        cells_out[d][l] = 0;
        cells_in[d][l] = 0;
        restart_counts(d, l, 0);
      end
    cells_in_flight_lost = 0;
  endfunction

  function void restart_counts(int d, int l, longint now);
    in_flight[d][l].delete();
    txp[d][l].restart();
    data_sent[d][l] = 0;
    ctrl_sent[d][l] = 0;
    data_ret[d][l] = 0;
    ctrl_ret[d][l] = 0;
    data_in[d][l] = 0;
    ctrl_in[d][l] = 0;
    last_credit_tx[d][l] = now;
  endfunction

  function int peer(int d);
    return TB_DEVS - 1 - d;
  endfunction

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------

  // Words in flight are lost with the link, and the frames they close are
  // booked as lost
  function void mesh_down(longint now, int l);
    for (int d = 0; d < TB_DEVS; d++) begin
      foreach (in_flight[d][l][i]) begin
        if (in_flight[d][l][i].kind == FT_DATA) begin
          late_for_down++;
          cells_in_flight_lost++;
        end
        if (in_flight[d][l][i].kind == FT_CTRL) begin
          late_for_down++;
          cells_in_flight_lost++;
          control_lost(d, in_flight[d][l][i].frame);
        end
      end
      up[d][l] = 0;
      down_at[d][l] = now;
      restart_counts(d, l, now);
    end
    links_lost++;
    tb_log::note($sformatf("mesh link %0d down", l));
  endfunction

  function void mesh_link_state(longint now, int l);
    bit in_reset;
    bit released;
    bit failing;
    in_reset = 0;
    released = 0;
    failing = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      if (!in_rst_n[d]) in_reset = 1;
      if (in_rst_n[d] && !rst_prev[d]) released = 1;
      if (fail_req[d][l]) failing = 1;
    end
    if (in_reset) begin
      if (up[0][l]) mesh_down(now, l);
      up_at[0][l] = -1;
      return;
    end
    if (released) up_at[0][l] = now + longint'(rng.range(up_delay_min, up_delay_max));
    if (failing) begin
      int len;
      len = 0;
      for (int d = 0; d < TB_DEVS; d++) begin
        if (fail_req[d][l]) len = fail_len[d][l] > len ? fail_len[d][l] : len;
        fail_req[d][l] = 0;
      end
      if (up[0][l]) mesh_down(now, l);
      up_at[0][l] = now + longint'(len);
    end
    if (!up[0][l] && up_at[0][l] >= 0 && now >= up_at[0][l]) begin
      up_at[0][l] = -1;
      for (int d = 0; d < TB_DEVS; d++) begin
        up[d][l] = 1;
        restart_counts(d, l, now);
      end
      tb_log::note($sformatf("mesh link %0d up", l));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Frames leaving a device
  // ---------------------------------------------------------------------------

  function void sent(longint now, int d, int l, bit [127:0] word);
    mesh_word_t w;
    frame_t f;
    w.word = word;
    w.due = now + longint'(base_delay + skew[d][l]);
    w.kind = 0;
    w.frame.data = '0;
    if (txp[d][l].push(word, f)) begin
      w.kind = f.kind;
      w.frame = f;
      frame_out(now, d, l, f);
    end
    in_flight[d][l].push_back(w);
  endfunction

  function void frame_out(longint now, int d, int l, frame_t f);
    int e;
    e = peer(d);
    case (f.kind)
      FT_LINK: begin
        bit [7:0] lag;
        last_credit_tx[d][l] = now;
        if (int'(f.data[22:16]) != sb.dev_id[d] || f.data[23] != 0 || f.data[31:24] != 0 || f.data[95:64] != 0)
          tb_log::error($sformatf("device %0d link %0d: credit frame with a wrong id or reserved bits:%s", d, l,
                                  hex_frame(f.data, 1)));
        // Returns never pass the cells delivered, and the sent count never
        // runs ahead of the cells that left
        lag = data_in[d][l] - f.data[39:32];
        if (lag >= 8'd128)
          tb_log::error($sformatf("device %0d link %0d returns %0d data credits with %0d cells received", d, l,
                                  f.data[39:32], data_in[d][l]));
        lag = ctrl_in[d][l] - f.data[55:48];
        if (lag >= 8'd128)
          tb_log::error($sformatf("device %0d link %0d returns %0d control credits with %0d cells received", d, l,
                                  f.data[55:48], ctrl_in[d][l]));
        lag = data_sent[d][l] - f.data[47:40];
        if (lag >= 8'd128)
          tb_log::error($sformatf("device %0d link %0d counts %0d data cells sent, %0d left it", d, l, f.data[47:40],
                                  data_sent[d][l]));
      end
      FT_DATA: begin
        bit [7:0] outstanding;
        cells_out[d][l]++;
        data_sent[d][l]++;
        outstanding = data_sent[d][l] - data_ret[d][l];
        if (int'(outstanding) > (pkm_dpi_reg(d, R_LINK_CREDITS) & 'hFF))
          tb_log::error($sformatf("device %0d link %0d has %0d data cells outstanding, more than its credits", d, l,
                                  outstanding));
        f.src_dev = hdr_src(f.data);
        f.dst_dev = hdr_dst(f.data);
        if (f.src_dev != sb.dev_id[d] || f.dst_dev != sb.dev_id[e])
          tb_log::error($sformatf("device %0d link %0d: data cell from %0d to %0d in a mesh of %0d and %0d", d, l,
                                  f.src_dev, f.dst_dev, sb.dev_id[d], sb.dev_id[e]));
        last_cell_move = now;
        stream_of(f.src_dev, f.dst_dev, hdr_tc(f.data)).add(f, now);
      end
      FT_CTRL: begin
        bit off_hit;
        bit [7:0] outstanding;
        cells_out[d][l]++;
        ctrl_sent[d][l]++;
        outstanding = ctrl_sent[d][l] - ctrl_ret[d][l];
        if (int'(outstanding) > ((pkm_dpi_reg(d, R_LINK_CREDITS) >> 8) & 'hFF))
          tb_log::error($sformatf("device %0d link %0d has %0d control cells outstanding, more than its credits", d, l,
                                  outstanding));
        f.src_dev = hdr_src(f.data);
        f.dst_dev = hdr_dst(f.data);
        if (f.src_dev != sb.dev_id[d] || f.dst_dev != sb.dev_id[e])
          tb_log::error($sformatf("device %0d link %0d: control cell from %0d to %0d in a mesh of %0d and %0d", d, l,
                                  f.src_dev, f.dst_dev, sb.dev_id[d], sb.dev_id[e]));
        control_cell(now, d, f, off_hit);
      end
      default: ;
    endcase
  endfunction

  // The last word of a frame reached the peer
  function void frame_in(int d, int l, mesh_word_t w);
    int e;
    e = peer(d);
    case (w.kind)
      FT_LINK: begin
        data_ret[e][l] = w.frame.data[39:32];
        ctrl_ret[e][l] = w.frame.data[55:48];
      end
      FT_DATA: begin
        cells_in[e][l]++;
        data_in[e][l]++;
      end
      FT_CTRL: begin
        cells_in[e][l]++;
        ctrl_in[e][l]++;
        control_passed(w.frame);
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  virtual function void tick(longint now);
    note_isolation(now);
    for (int l = 0; l < TB_LINKS; l++) mesh_link_state(now, l);
    for (int d = 0; d < TB_DEVS; d++) rst_prev[d] = in_rst_n[d];

    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++) begin
        if (up[d][l] && tx_ready[d][l] && in_tx_valid[d][l]) sent(now, d, l, in_tx_data[d][l]);
        if (up[d][l] && now - last_credit_tx[d][l] > longint'(keepalive[d] + keepalive_slack)) begin
          tb_log::error($sformatf("device %0d link %0d sent no credit frame for %0d cycles (KEEPALIVE %0d)", d, l,
                                  now - last_credit_tx[d][l], keepalive[d]));
          last_credit_tx[d][l] = now;
        end
      end

    // Next strobes and received words
    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++) begin
        int e;
        e = peer(d);
        rx_valid[e][l] = 0;
        if (up[d][l] && in_flight[d][l].size() != 0 && in_flight[d][l][0].due <= now) begin
          mesh_word_t w;
          w = in_flight[d][l].pop_front();
          rx_valid[e][l] = 1;
          rx_data[e][l] = w.word;
          if (w.kind != 0) frame_in(d, l, w);
        end
        acc_tx[d][l] += rate_num;
        tx_ready[d][l] = acc_tx[d][l] >= rate_den && up[d][l];
        if (acc_tx[d][l] >= rate_den) acc_tx[d][l] -= rate_den;
      end

    if (now % 64 == 0) foreach (streams[k]) streams[k].poll(now);
  endfunction

  // Cells of the reset device's contexts start again from sequence zero
  virtual function void device_reset(int d);
    int keys[$];
    foreach (streams[k]) begin
      if ((k >> 10) == sb.dev_id[d]) keys.push_back(k);
      else if (((k >> 3) & 'h7F) == sb.dev_id[d]) streams[k].device_reset();
    end
    foreach (keys[i]) streams.delete(keys[i]);
    credit_units_out[d] = 0;
    for (int l = 0; l < TB_LINKS; l++) begin
      cells_out[d][l] = 0;
      cells_in[d][l] = 0;
    end
    for (int e = 0; e < TB_DEVS; e++) begin
      clear_pair(d, e);
      clear_pair(e, d);
      ack_seen[d][e] = 0;
      ack_seen[e][d] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  // Once quiet, no cell is on a wire and every link credit is back
  virtual function void final_check();
    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++) begin
        bit [7:0] data_out;
        bit [7:0] ctrl_out;
        if (!up[d][l]) continue;
        foreach (in_flight[d][l][i])
          if (in_flight[d][l][i].kind == FT_DATA || in_flight[d][l][i].kind == FT_CTRL) begin
            tb_log::error($sformatf("device %0d link %0d: cells still on the wire", d, l));
            break;
          end
        data_out = data_sent[d][l] - data_ret[d][l];
        ctrl_out = ctrl_sent[d][l] - ctrl_ret[d][l];
        if (data_out != 0 || ctrl_out != 0)
          tb_log::error($sformatf("device %0d link %0d: %0d data and %0d control link credits never returned", d, l,
                                  data_out, ctrl_out));
      end
    foreach (streams[k]) begin
      if (streams[k].pending.size() != 0)
        tb_log::error($sformatf("%s: %0d cells wait behind sequence %0d that never came", streams[k].name,
                                streams[k].pending.size(), streams[k].next_seq));
    end
  endfunction
endclass

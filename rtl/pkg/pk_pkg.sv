// =============================================================================
// pk_pkg.sv : shared sizes, formats and unit channel types
// =============================================================================

package pk_pkg;

  // ---------------------------------------------------------------------------
  // Builds and size profiles
  // ---------------------------------------------------------------------------

  typedef enum logic {
    TOPO_FABRIC = 1'b0,
    TOPO_MESH   = 1'b1
  } topology_e;

  typedef enum logic {
    PROFILE_FULL    = 1'b0,
    PROFILE_REDUCED = 1'b1
  } profile_e;

  // Every array depth of a build. Field widths below are fixed at the full
  // size, so unit ports are the same in every build.
  typedef struct packed {
    int unsigned mesh;          // 1 in the mesh build
    int unsigned voq_ports;
    int unsigned voqs;
    int unsigned buf_pages;
    int unsigned descriptors;
    int unsigned mc_groups;
    int unsigned mc_members;
    int unsigned links;
    int unsigned devices;
    int unsigned reo_contexts;
    int unsigned reo_slots;
    int unsigned egr_pages;
    int unsigned rsv_flows;
    int unsigned groups;        // spray groups: 1 fabric, links / 4 mesh
  } build_t;

  localparam int unsigned MESH_LINKS_PER_PEER = 4;

  function automatic build_t make_build(topology_e topology, profile_e profile);
    build_t build;
    build.mesh = (topology == TOPO_MESH) ? 1 : 0;
    if (profile == PROFILE_FULL) begin
      build.voq_ports    = 1024;
      build.buf_pages    = 16384;
      build.descriptors  = 16384;
      build.mc_groups    = 4096;
      build.mc_members   = 16384;
      build.links        = 12;
      build.devices      = 128;
      build.reo_slots    = 2048;
      build.egr_pages    = 4096;
      build.rsv_flows    = 64;
    end else begin
      build.voq_ports    = 128;
      build.buf_pages    = 1024;
      build.descriptors  = 1024;
      build.mc_groups    = 256;
      build.mc_members   = 1024;
      build.links        = 4;
      build.devices      = 16;
      build.reo_slots    = 1024;
      build.egr_pages    = 1024;
      build.rsv_flows    = 16;
    end
    build.voqs         = build.voq_ports * 8;
    build.reo_contexts = build.devices * 8;
    build.groups       = (topology == TOPO_MESH) ? build.links / MESH_LINKS_PER_PEER : 1;
    return build;
  endfunction

  // Default build of a unit on its own. Unit synthesis defines
  // PK_UNIT_PROFILE_FULL to time a unit at the full profile.
`ifdef PK_UNIT_PROFILE_FULL
  localparam build_t BUILD_DEFAULT = make_build(TOPO_FABRIC, PROFILE_FULL);
`else
  localparam build_t BUILD_DEFAULT = make_build(TOPO_FABRIC, PROFILE_REDUCED);
`endif

  // ---------------------------------------------------------------------------
  // Identifier widths
  // ---------------------------------------------------------------------------

  localparam int unsigned CLASSES      = 8;
  localparam int unsigned TC_W         = 3;
  localparam int unsigned DEV_W        = 7;
  localparam int unsigned MAX_DEVICES  = 128;
  localparam int unsigned EGR_PORTS    = 32;
  localparam int unsigned PORT_W       = 5;
  localparam int unsigned SYSPORT_W    = DEV_W + PORT_W;
  localparam int unsigned VOQ_PORT_W   = 10;
  localparam int unsigned VOQ_W        = VOQ_PORT_W + TC_W;
  localparam int unsigned PAGE_W       = 14;
  localparam int unsigned DESC_W       = 14;
  localparam int unsigned MC_GROUP_W   = 12;
  localparam int unsigned MC_MEMBER_W  = 14;
  localparam int unsigned MC_REFS_W    = 11;
  localparam int unsigned MAX_LINKS    = 12;
  localparam int unsigned LINK_W       = 4;
  localparam int unsigned CTX_W        = DEV_W + TC_W;
  localparam int unsigned SLOT_W       = 11;
  localparam int unsigned EGR_PAGE_W   = 12;
  localparam int unsigned RSV_FLOW_W   = 6;
  localparam int unsigned SEQ_W        = 14;
  localparam int unsigned EPOCH_W      = 2;
  localparam int unsigned PKT_INDEX_W  = 16;
  localparam int unsigned TAG_W        = 8;
  localparam int unsigned LEN_W        = 14;
  localparam int unsigned PKT_COST_W   = LEN_W + 1;      // length plus overhead
  localparam int unsigned BYTES_W      = 32;
  localparam int unsigned BAL_W        = 24;
  localparam int unsigned OCC_W        = 21;
  localparam int unsigned APB_ADDR_W   = 16;

  // Session generation of a peer device, advanced at each of its resets
  localparam int unsigned VOQ_GEN_W    = 3;

  // ---------------------------------------------------------------------------
  // Datapath and format sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned BEAT_BYTES       = 128;
  localparam int unsigned BEAT_W           = 8 * BEAT_BYTES;
  localparam int unsigned BEAT_CNT_W       = 8;
  localparam int unsigned WORD_BYTES       = 16;
  localparam int unsigned WORD_W           = 8 * WORD_BYTES;
  localparam int unsigned CELL_MIN_WORDS   = 4;
  localparam int unsigned CELL_MAX_WORDS   = 16;
  localparam int unsigned CELL_WORDS_W     = 5;
  localparam int unsigned CELL_W           = CELL_MAX_WORDS * WORD_W;
  localparam int unsigned CELL_HDR_BYTES   = 16;
  localparam int unsigned CRC_BYTES        = 4;
  localparam int unsigned CELL_MAX_PAYLOAD = CELL_MAX_WORDS * WORD_BYTES - CELL_HDR_BYTES - CRC_BYTES;
  localparam int unsigned PKT_HDR_BYTES    = 8;
  localparam int unsigned CTRL_CELL_WORDS  = 4;
  localparam int unsigned CTRL_CELL_W      = CTRL_CELL_WORDS * WORD_W;
  localparam int unsigned CTRL_MSG_W       = 64;
  localparam int unsigned CTRL_MSGS_MAX    = 5;
  localparam int unsigned MIN_PKT_BYTES    = 1;
  localparam int unsigned MAX_PKT_BYTES    = 9216;
  localparam int unsigned PAGE_BYTES       = 256;
  localparam int unsigned BEATS_PER_PAGE   = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned MAX_PKT_PAGES    = MAX_PKT_BYTES / PAGE_BYTES;
  localparam int unsigned PKT_PAGES_W      = 6;
  localparam int unsigned CREDIT_BYTES     = 2048;
  localparam int unsigned REO_SLOT_BYTES   = 128;
  localparam int unsigned LINK_CNT_W       = 8;

  // No-header marker in the first-offset field of a cell header
  localparam logic [7:0] NO_FIRST_HEADER = 8'hFF;

  // ---------------------------------------------------------------------------
  // Cell pools
  // ---------------------------------------------------------------------------

  // pk_buf reserves queue room in pk_ftx for every packet before it pops it.
  // Pool 0 is the loopback, pool 1 + g the spray group g, and pool
  // 1 + groups + l the side queue of link l (fabric build only). A device
  // on POOL_NONE may not start a burst.
  localparam int unsigned POOL_W          = 4;
  localparam int unsigned MAX_POOLS       = 14;
  localparam int unsigned POOL_LOOPBACK   = 0;
  localparam int unsigned POOL_ROOM_W     = 9;
  localparam int unsigned PKT_CELLS_W     = 6;
  localparam int unsigned PKT_CELLS_MAX   = (MAX_PKT_BYTES + 255 + PKT_HDR_BYTES + CELL_MAX_PAYLOAD - 1)
                                            / CELL_MAX_PAYLOAD;
  localparam int unsigned LB_POOL_CELLS   = 64;
  localparam int unsigned LINK_POOL_CELLS = 56;
  localparam int unsigned MESH_POOL_CELLS = 128;
  localparam int unsigned POOL_NONE       = 15;

  // verilator lint_off UNUSEDSIGNAL
  // Only the topology, link and group counts of a build are read
  function automatic int unsigned cell_pools(build_t build);
    return 1 + build.groups + ((build.mesh != 0) ? 0 : build.links);
  endfunction

  function automatic logic [POOL_W-1:0] group_pool(int unsigned group);
    return POOL_W'(1 + group);
  endfunction

  function automatic logic [POOL_W-1:0] link_pool(build_t build, int unsigned link);
    return POOL_W'(1 + build.groups + link);
  endfunction

  // Spray group of a link
  function automatic int unsigned link_group(build_t build, int unsigned link);
    return (build.mesh != 0) ? link / MESH_LINKS_PER_PEER : 0;
  endfunction

  // Group pool of the fabric build: the store rows left after the side queues
  function automatic int unsigned group_pool_cells(build_t build);
    if (build.mesh != 0) begin
      return MESH_POOL_CELLS;
    end
    return ((build.links > 4) ? 768 : 384) - build.links * LINK_POOL_CELLS;
  endfunction

  function automatic int unsigned pool_cells(build_t build, int unsigned pool);
    if (pool == POOL_LOOPBACK) begin
      return LB_POOL_CELLS;
    end else if (pool <= build.groups) begin
      return group_pool_cells(build);
    end else if (pool < cell_pools(build)) begin
      return LINK_POOL_CELLS;
    end
    return 0;
  endfunction

  // Cell slots of the pk_ftx store: every pool but the loopback
  function automatic int unsigned store_cells(build_t build);
    return build.groups * group_pool_cells(build) + ((build.mesh != 0) ? 0 : build.links * LINK_POOL_CELLS);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // pk_seg to pk_buf, units reserved for a packet and not used by its cells
  typedef struct packed {
    logic [POOL_W-1:0]       pool;
    logic [PKT_CELLS_W:0]    cells;
  } pool_ret_t;

  // ---------------------------------------------------------------------------
  // Host stream sideband
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [PORT_W-1:0]     src_port;     // [32:28]
    logic [MC_GROUP_W-1:0] mc_group;     // [27:16]
    logic                  mc;           // [15]
    logic [TC_W-1:0]       tc;           // [14:12]
    logic [SYSPORT_W-1:0]  dst_sysport;  // [11:0] device [11:5], port [4:0]
  } ing_tuser_t;

  typedef struct packed {
    logic [SYSPORT_W-1:0]  src_sysport;  // [19:8]
    logic [TC_W-1:0]       tc;           // [7:5]
    logic [PORT_W-1:0]     port;         // [4:0]
  } egr_tuser_t;

  localparam int unsigned ING_TUSER_W = $bits(ing_tuser_t);
  localparam int unsigned EGR_TUSER_W = $bits(egr_tuser_t);

  // ---------------------------------------------------------------------------
  // Link frame formats
  // ---------------------------------------------------------------------------

  // Byte 0 of every frame on a link
  typedef enum logic [7:0] {
    CELL_DATA  = 8'h01,
    CELL_CTRL  = 8'h02,
    CELL_LINK  = 8'h03,
    CELL_REACH = 8'h04
  } cell_type_e;

  localparam logic [7:0] CELL_FLAG_BURST_END = 8'h01;

  // Cell header, word 0 of a data, control or reachability cell. Byte k of the
  // header sits at bits [8k+7:8k], and multi-byte fields are little-endian.
  typedef struct packed {
    logic [31:0]            reserved;       // bytes 12..15
    logic [7:0]             payload_bytes;  // byte 11, data: payload used; control: messages
    logic [7:0]             flags;          // byte 10
    logic [PKT_INDEX_W-1:0] pkt_index;      // bytes 8..9
    logic [7:0]             first_offset;   // byte 7, payload offset of first header
    logic [EPOCH_W-1:0]     epoch;          // byte 6 [7:6]
    logic [SEQ_W-1:0]       seq;            // bytes 5..6 [13:0]
    logic [4:0]             reserved_tc;    // byte 4 [7:3]
    logic [TC_W-1:0]        tc;             // byte 4 [2:0]
    logic                   reserved_dst;   // byte 3 [7]
    logic [DEV_W-1:0]       dst_dev;        // byte 3
    logic                   reserved_src;   // byte 2 [7]
    logic [DEV_W-1:0]       src_dev;        // byte 2
    logic [7:0]             words;          // byte 1, cell length in 16-byte words
    cell_type_e             cell_type;      // byte 0
  } cell_hdr_t;

  // Packet header, ahead of every packet in the cell payload stream
  typedef struct packed {
    logic [15:0]            reserved;       // bytes 6..7
    logic [7:0]             flags;          // byte 5
    logic [3:0]             reserved_sp;    // byte 4 [7:4]
    logic [SYSPORT_W-1:0]   src_sysport;    // bytes 3..4
    logic [2:0]             reserved_port;  // byte 2 [7:5]
    logic [PORT_W-1:0]      egr_port;       // byte 2
    logic [1:0]             reserved_len;   // byte 1 [7:6]
    logic [LEN_W-1:0]       length;         // bytes 0..1
  } pkt_hdr_t;

  localparam logic [7:0] PKT_FLAG_MC = 8'h01;

  // Link credit frame, one word. Counts are cumulative modulo 256.
  typedef struct packed {
    logic [31:0]            crc;            // bytes 12..15, over bytes 0..11
    logic [31:0]            reserved;       // bytes 8..11
    logic [LINK_CNT_W-1:0]  ctrl_sent;      // byte 7
    logic [LINK_CNT_W-1:0]  ctrl_returned;  // byte 6
    logic [LINK_CNT_W-1:0]  data_sent;      // byte 5
    logic [LINK_CNT_W-1:0]  data_returned;  // byte 4
    logic [7:0]             flags;          // byte 3
    logic                   reserved_src;   // byte 2 [7]
    logic [DEV_W-1:0]       src_dev;        // byte 2, announces the sender
    logic [7:0]             words;          // byte 1, always 1
    cell_type_e             cell_type;      // byte 0, CELL_LINK
  } link_frame_t;

  // ---------------------------------------------------------------------------
  // Control messages
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    MSG_NONE          = 8'd0,
    MSG_FLOW_STATUS   = 8'd1,
    MSG_CREDIT        = 8'd2,
    MSG_SETUP         = 8'd3,
    MSG_ACCEPT        = 8'd4,
    MSG_REFUSE        = 8'd5,
    MSG_RELEASE       = 8'd6,
    MSG_RELEASE_ACK   = 8'd7,
    MSG_SYNC_REQ      = 8'd8,
    MSG_SYNC_ACK      = 8'd9,
    MSG_CREDIT_RET    = 8'd10,
    MSG_CREDIT_SETTLE = 8'd11
  } msg_type_e;

  // Credit, credit return and credit settle carry the session epoch of the
  // pair in byte 1 bits [6:5] (reserved_port [1:0]), and zero in bit 7
  function automatic logic msg_has_epoch(msg_type_e msg_type);
    return (msg_type == MSG_CREDIT) || (msg_type == MSG_CREDIT_RET) ||
           (msg_type == MSG_CREDIT_SETTLE);
  endfunction

  // Sync request and ack: argument bit of the sender's clean flag, above the
  // two epochs of the ack
  localparam int unsigned SYNC_ARG_CLEAN = 2 * EPOCH_W;

  // Flow status ON: argument bit set when one credit covers the VOQ's lack
  localparam int unsigned STATUS_ARG_SINGLE = 0;

  // Eight bytes, byte 0 first, multi-byte fields little-endian
  typedef struct packed {
    logic [31:0]            arg;            // bytes 4..7
    logic [TAG_W-1:0]       tag;            // byte 3
    logic [3:0]             reserved_tc;    // byte 2 [7:4]
    logic                   on;             // byte 2 [3]
    logic [TC_W-1:0]        tc;             // byte 2 [2:0]
    logic [2:0]             reserved_port;  // byte 1 [7:5]
    logic [PORT_W-1:0]      port;           // byte 1
    msg_type_e              msg_type;       // byte 0
  } ctrl_msg_t;

  // Credit and settle messages carry the VOQ's credit count modulo 4,096 as
  // {reserved_tc, tag}: bits [7:0] in the tag, bits [11:8] in byte 2 [7:4]
  localparam int unsigned CREDIT_COUNT_W = 12;

  // A message between pk_ctl and a unit, with the peer device it goes to or
  // came from
  typedef struct packed {
    logic [DEV_W-1:0]       peer;
    ctrl_msg_t              msg;
  } peer_msg_t;

  // ---------------------------------------------------------------------------
  // Ingress channels
  // ---------------------------------------------------------------------------

  // pk_ing_rx to pk_buf, one beat of an admitted packet
  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic                   sop;
    logic                   eop;
    logic                   discard;        // with eop: free the chain
  } buf_wr_t;

  // pk_buf to pk_ing_rx, chain of a finished packet
  typedef struct packed {
    logic [PAGE_W-1:0]      first_page;
    logic [PKT_PAGES_W-1:0] pages;
    logic                   aborted;
  } buf_wr_done_t;

  // pk_buf to pk_ing_rx, one per descriptor popped by a read or a flush.
  // Pages are non-zero only for the reader that frees the chain.
  typedef struct packed {
    logic                   mc;             // multicast pool of class voq[2:0]
    logic [VOQ_W-1:0]       voq;
    logic [PKT_PAGES_W-1:0] pages;
  } page_rel_t;

  // pk_ing_rx to pk_voq, at the last beat
  typedef struct packed {
    logic                   mc;
    logic [VOQ_W-1:0]       voq;
    logic [PORT_W-1:0]      src_port;
    logic [PAGE_W-1:0]      first_page;
    logic [LEN_W-1:0]       length;
    logic [PKT_PAGES_W-1:0] pages;
    logic [MC_REFS_W-1:0]   refs;           // replicas charged at admission, 1 unicast
    logic [MC_MEMBER_W-1:0] base;           // member list base, read with refs
  } enq_req_t;

  // pk_voq to pk_buf, one descriptor per unicast packet or multicast replica
  typedef struct packed {
    logic [VOQ_W-1:0]       voq;
    logic [PAGE_W-1:0]      first_page;
    logic [LEN_W-1:0]       length;
    logic [PORT_W-1:0]      src_port;
    logic [PKT_PAGES_W-1:0] pages;
    logic                   mc;
    logic                   set_refs;       // first replica sets the chain count
    logic [MC_REFS_W-1:0]   refs;
  } desc_enq_t;

  // pk_ing_sched to pk_voq, start a burst on a VOQ
  typedef struct packed {
    logic [VOQ_W-1:0]       voq;
  } burst_req_t;

  // pk_voq to pk_buf, a burst or a flush for the dequeue engine
  typedef struct packed {
    logic [VOQ_W-1:0]       voq;
    logic signed [BAL_W-1:0] balance;
    logic [DEV_W-1:0]       dst_dev;
    logic [PORT_W-1:0]      dst_port;
    logic                   flush;
    logic [VOQ_GEN_W-1:0]   gen;            // destination's generation at burst start
    logic                   right;          // a packet may overdraw a positive balance
  } burst_t;

  // pk_buf to pk_voq, what a burst or flush took
  typedef struct packed {
    logic [VOQ_W-1:0]       voq;
    logic [15:0]            packets;
    logic [BYTES_W-1:0]     bytes;          // packet lengths
    logic [BYTES_W-1:0]     cost;           // lengths plus overhead
    logic                   empty;          // list empty after the burst
    logic                   flush;
    logic                   unfit;          // stopped at a head that does not fit
    logic [PKT_COST_W-1:0]  head;           // that head's cost
  } burst_rpt_t;

  // pk_voq to pk_ing_sched
  typedef struct packed {
    logic [VOQ_W-1:0]       voq;
    logic [DEV_W-1:0]       dst_dev;
    logic                   eligible;
    logic                   reserved;
    logic                   burst_done;
  } elig_evt_t;

  // pk_buf to pk_seg, one beat of a dequeued packet. Bytes sit from byte 0.
  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic [BEAT_CNT_W-1:0]  bytes;
    logic                   sop;
    logic                   eop;
    logic                   burst_end;
    logic [DEV_W-1:0]       dst_dev;
    logic [TC_W-1:0]        tc;
    logic [PORT_W-1:0]      dst_port;
    logic [PORT_W-1:0]      src_port;
    logic [LEN_W-1:0]       length;
    logic                   mc;
    logic [VOQ_GEN_W-1:0]   gen;            // tag of the packet's burst
    logic [POOL_W-1:0]      pool;           // pool of the packet's burst
    logic [PKT_CELLS_W-1:0] cells;          // pool units reserved for the packet
  } seg_beat_t;

  // ---------------------------------------------------------------------------
  // Cell channels
  // ---------------------------------------------------------------------------

  // Whole cell, word 0 at bits [127:0], CRC bytes zero until pk_ftx fills them
  typedef struct packed {
    logic [CELL_W-1:0]       data;
    logic [CELL_WORDS_W-1:0] words;
    logic [DEV_W-1:0]        dst_dev;
  } cell_t;

  // pk_ctl to pk_ftx, link chosen by pk_ctl (MAX_LINKS means loopback)
  typedef struct packed {
    logic [CTRL_CELL_W-1:0]  data;
    logic [DEV_W-1:0]        dst_dev;
    logic [LINK_W-1:0]       link;
  } ctrl_cell_t;

  localparam logic [LINK_W-1:0] LOOPBACK_LINK = LINK_W'(MAX_LINKS);

  // pk_ftx to pk_frx, internal loopback
  typedef struct packed {
    logic [CELL_W-1:0]       data;
    logic [CELL_WORDS_W-1:0] words;
    logic                    ctrl;
  } lb_cell_t;

  // pk_frx to pk_reo
  typedef struct packed {
    logic [CELL_W-1:0]       data;
    logic [CELL_WORDS_W-1:0] words;
    logic [LINK_W-1:0]       link;
  } rx_cell_t;

  // pk_frx to pk_ctl
  typedef struct packed {
    logic [CTRL_CELL_W-1:0]  data;
    logic [LINK_W-1:0]       link;
  } rx_ctrl_t;

  // pk_frx to pk_ftx, per link
  typedef struct packed {
    logic [LINK_CNT_W-1:0]   peer_data_returned;
    logic [LINK_CNT_W-1:0]   peer_ctrl_returned;
    logic [LINK_CNT_W-1:0]   own_data_returned;
    logic [LINK_CNT_W-1:0]   own_ctrl_returned;
  } link_credit_t;

  // pk_frx to pk_ftx, a reachability cell from a fabric element
  typedef struct packed {
    logic [LINK_W-1:0]       link;
    logic [MAX_DEVICES-1:0]  reach;
  } reach_upd_t;

  // ---------------------------------------------------------------------------
  // Egress channels
  // ---------------------------------------------------------------------------

  // pk_reo to pk_egr_tx, one beat of a packet in order, from byte 0. Beats
  // of different contexts interleave; each context has at most one packet
  // open, and every beat but a packet's last is full.
  typedef struct packed {
    logic [BEAT_W-1:0]      data;
    logic [BEAT_CNT_W-1:0]  bytes;
    logic                   sop;
    logic                   eop;
    logic                   drop;           // with eop: discard the open packet
    logic [CTX_W-1:0]       ctx;            // {source device, class}
    logic [PORT_W-1:0]      egr_port;       // valid with sop
    logic [TC_W-1:0]        tc;
    logic [SYSPORT_W-1:0]   src_sysport;    // valid with sop
    logic [LEN_W-1:0]       length;         // valid with sop
  } egr_beat_t;

  // pk_egr_tx to pk_egr_sched, a packet arriving at egress (at its sop)
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [TC_W-1:0]        tc;
    logic [DEV_W-1:0]       src_dev;
    logic [LEN_W-1:0]       length;
  } egr_arrival_t;

  // ---------------------------------------------------------------------------
  // Reservations and peer resets
  // ---------------------------------------------------------------------------

  // pk_ctl to pk_ing_rx (buffer minimum) or pk_egr_sched (rate)
  typedef struct packed {
    logic                    release_flow;
    logic [RSV_FLOW_W-1:0]   flow;
    logic [VOQ_W-1:0]        voq;           // source VOQ, or egress port and class
    logic [DEV_W-1:0]        peer;
    logic [15:0]             rate;          // bytes per cycle, 8.8 fixed point
    logic [PAGE_W:0]         min_pages;
  } rsv_req_t;

  typedef struct packed {
    logic [RSV_FLOW_W-1:0]   flow;
    logic                    granted;
  } rsv_rsp_t;

  // pk_ctl to pk_voq, mark or clear a reserved-flow VOQ
  typedef struct packed {
    logic [VOQ_W-1:0]        voq;
    logic                    reserved;
  } voq_rsv_t;

  // ---------------------------------------------------------------------------
  // Registers, tables and statistics
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    TBL_NONE      = 4'd0,
    TBL_MAP       = 4'd1,   // system port to VOQ port, pk_ing_rx and pk_voq copies
    TBL_VOQ_ATTR  = 4'd2,   // VOQ port to destination device and port
    TBL_VOQ_MIN   = 4'd3,   // reserved minimum pages per VOQ
    TBL_MC_GROUP  = 4'd4,   // group to member list base and count
    TBL_MC_MEMBER = 4'd5,   // member entry to VOQ port
    TBL_REACH     = 4'd6,   // reachability override per link
    TBL_VOQ_STATE = 4'd7    // VOQ backlog and balance, read only
  } tbl_id_e;

  typedef struct packed {
    logic                    write;
    tbl_id_e                 table_id;
    logic [15:0]             addr;
    logic [31:0]             wdata;
  } tbl_req_t;

  typedef struct packed {
    logic                    valid;
    logic                    error;         // write refused, entry unchanged
    logic [31:0]             rdata;
  } tbl_rsp_t;

  // Reset values of the configuration registers
  localparam logic [7:0]  PKT_OVERHEAD_RESET    = 8'd20;
  localparam logic [15:0] LOSS_TIMEOUT_RESET    = 16'd1200;
  localparam logic [15:0] LOSS_TICK_RESET       = 16'd200;
  localparam logic [15:0] STATUS_INTERVAL_RESET = 16'd64;
  localparam logic [15:0] KEEPALIVE_RESET       = 16'd256;
  localparam logic [15:0] REACH_AGE_RESET       = 16'd4096;
  localparam logic [15:0] SYNC_GUARD_RESET      = 16'd8192;
  localparam logic [15:0] SETUP_TIMEOUT_RESET   = 16'd16384;
  localparam logic [15:0] RTT_INTERVAL_RESET    = 16'd0;
  localparam logic [15:0] REO_QUOTA_RESET       = 16'd2048;
  localparam logic [15:0] SETTLE_WAIT_RESET     = 16'd8192;
  localparam logic [8:0]  PAGE_FACTOR_RESET     = 9'h002;    // 2^2, second term off
  localparam logic [15:0] PEER_LOSS_TICK_RESET  = 16'd128;
  localparam logic [7:0]  LINK_DATA_CRED_RESET  = 8'd16;
  localparam logic [7:0]  LINK_CTRL_CRED_RESET  = 8'd4;
  localparam logic [7:0]  SPRAY_THRESHOLD_RESET = 8'd32;
  localparam logic [15:0] PORT_RATE_RESET       = 16'h5355;  // 83.33 B/cycle
  localparam logic [OCC_W-1:0] PAUSE_THRESHOLD_RESET = OCC_W'(262144);
  localparam logic [15:0] QUANTUM_RESET         = 16'd2048;
  localparam logic [3:0]  ALPHA_RESET           = 4'd2;
  localparam logic        DEV_SHARE_RESET       = 1'b1;

  // Configuration from pk_regs to every unit
  typedef struct packed {
    logic [DEV_W-1:0]                  dev_id;
    logic [MAX_DEVICES-1:0]            peer_enable;
    logic [2:0][DEV_W-1:0]             mesh_peer;
    logic [7:0]                        pkt_overhead;
    logic [CLASSES-1:0][3:0]           alpha;
    logic                              dev_share;
    logic [CLASSES-1:0][PAGE_W:0]      mc_page_limit;
    logic [CLASSES-1:0][DESC_W:0]      mc_desc_limit;
    logic [15:0]                       status_interval;
    logic [15:0]                       keepalive;
    logic [7:0]                        link_data_credits;
    logic [7:0]                        link_ctrl_credits;
    logic [7:0]                        spray_threshold;
    logic [15:0]                       reach_age;
    logic [15:0]                       loss_timeout;
    logic [15:0]                       loss_tick;
    logic [15:0]                       sync_guard;
    logic [15:0]                       setup_timeout;
    logic [15:0]                       rtt_interval;
    logic [15:0]                       reo_quota;
    logic [15:0]                       settle_wait;
    logic [8:0]                        page_factor;    // [8] second term, [7:4] b, [3:0] a
    logic [15:0]                       peer_loss_tick;
    logic [EGR_PORTS-1:0][15:0]        port_rate;
    logic [EGR_PORTS-1:0][OCC_W-1:0]   pause_threshold;
    logic [CLASSES-1:0][15:0]          quantum;
  } regs_cfg_t;

  // One-cycle commands from pk_regs
  typedef struct packed {
    logic                    flush_valid;
    logic [VOQ_W-1:0]        flush_voq;
    logic                    setup_valid;
    rsv_req_t                setup;
    logic [PORT_W-1:0]       setup_port;     // egress port at the destination
  } regs_cmd_t;

  // Statistics events, one struct per unit. Each field is a pulse or a small
  // count per cycle, summed into counters by pk_regs.

  // Section pk_ing_rx
  typedef struct packed {
    logic                    pkt_accepted;
    logic                    drop_unmapped;
    logic                    drop_admission;
    logic                    drop_no_desc;
    logic                    drop_oversize;
    logic                    drop_mc_empty;
  } ing_rx_stats_t;

  // Section pk_buf
  typedef struct packed {
    logic                    pkt_dequeued;
    logic                    pkt_flushed;
  } buf_stats_t;

  // Section pk_voq
  typedef struct packed {
    logic                    credit_in;
    logic                    credit_returned;
    logic                    status_on_sent;
    logic                    status_off_sent;
  } voq_stats_t;

  // Operations of the pk_voq credit-side pipeline
  typedef enum logic [2:0] {
    VOQ_OP_REPORT = 3'd0,
    VOQ_OP_FLUSH  = 3'd1,
    VOQ_OP_CREDIT = 3'd2,
    VOQ_OP_WALK   = 3'd3,
    VOQ_OP_IDLE   = 3'd4,
    VOQ_OP_READ   = 3'd5,
    VOQ_OP_SEND   = 3'd6,
    VOQ_OP_PASS   = 3'd7
  } voq_op_e;

  typedef struct packed {
    voq_op_e                 kind;
    logic [VOQ_W-1:0]        voq;
    logic [15:0]             pkts;
    logic [BAL_W-1:0]        bytes;
    logic [BAL_W-1:0]        amount;   // credit bytes or burst cost
    logic [15:0]             snap;     // enqueued count, state word, burst generation,
                                       // credit count and probe flag
    logic                    flag;     // credit: overdraft right, report: unfit stop
    logic [PKT_COST_W-1:0]   head;     // report: cost of the head that did not fit
  } voq_op_t;

  // Section pk_ing_sched
  typedef struct packed {
    logic                    burst_started;
    logic                    dest_parked;
  } ing_sched_stats_t;

  // Section pk_seg
  localparam int unsigned SEG_DISCARD_W = 5;

  typedef struct packed {
    logic                     cell_sent;
    logic [SEG_DISCARD_W-1:0] pkt_discarded;  // packets discarded in this cycle
  } seg_stats_t;

  // Section pk_ftx
  typedef struct packed {
    logic [MAX_LINKS-1:0]    cell_sent;
    logic [MAX_LINKS-1:0]    link_down_discard;
    logic                    no_route_discard;
  } ftx_stats_t;

  // Section pk_frx
  // Receive staging per link and for the loopback, in cells. The link
  // credit registers must not exceed these, and pk_ftx starts the loopback
  // with exactly these credits.
  localparam int unsigned FRX_DATA_CELLS = 16;
  localparam int unsigned FRX_CTRL_CELLS = 4;

  // Links that share one set of staging lanes, each writing one lane class
  // in turn
  localparam int unsigned FRX_LANE_PHASES = 4;

  typedef struct packed {
    logic [MAX_LINKS-1:0]    cell_received;
    logic [MAX_LINKS-1:0]    crc_error;
    logic [MAX_LINKS-1:0]    malformed;
    logic [MAX_LINKS-1:0]    lost_cell;
  } frx_stats_t;

  // Section pk_reo
  typedef struct packed {
    logic                    drop_window;
    logic                    drop_epoch;
    logic                    drop_unsynced;
    logic [CLASSES-1:0]      loss_drop;
    logic                    pkt_released;
    logic                    reset_drop;     // cell flushed by a peer reset
  } reo_stats_t;

  // Section pk_egr_sched
  typedef struct packed {
    logic                    credit_issued;
    logic                    credit_returned;
    logic                    credit_settled;    // a settle retired credit
    logic                    settle_dropped;    // settle refused, stale or found the queue full
    logic [22:0]             settled_bytes;     // bytes retired in this cycle
  } egr_sched_stats_t;

  // Section pk_ctl
  typedef struct packed {
    logic                    ctrl_cell_sent;
    logic                    ctrl_cell_received;
    logic                    setup_refused;
    logic                    setup_timeout;
    logic                    sync_done;
    logic                    protocol_error;
    logic                    no_route_drop;   // control cell with no usable link
    logic                    peer_lost;       // peer declared lost
  } ctl_stats_t;

  // Section pk_egr_tx
  typedef struct packed {
    logic                    pkt_sent;
    logic                    drop_overflow;
    logic                    pkt_aborted;     // open chain freed by a drop beat
  } egr_tx_stats_t;

endpackage

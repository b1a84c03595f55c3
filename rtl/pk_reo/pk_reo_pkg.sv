// =============================================================================
// pk_reo_pkg.sv : reorder unit internal types
// =============================================================================

package pk_reo_pkg;

  import pk_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned REO_BANKS     = 4;
  localparam int unsigned REO_BANK_W    = 2;
  localparam int unsigned STAMP_W       = 6;
  localparam int unsigned REO_ENTRIES   = 3;
  localparam int unsigned ENTRY_W       = 2;
  localparam int unsigned SLOT_OFFSET_W = 7;
  localparam int unsigned CELL_OFFSET_W = 8;
  localparam int unsigned HELD_W        = 7;
  localparam int unsigned HEADER_W      = 8 * PKT_HDR_BYTES;

  // Slot reads counted against the turn quota are 128 bytes each
  localparam int unsigned SLOT_SHIFT    = 7;

  // ---------------------------------------------------------------------------
  // Cells and lists
  // ---------------------------------------------------------------------------

  // A stored cell: payload bytes 0..127 in the first slot, 128.. in the second
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [SLOT_W-1:0]  second;
    logic               two;
  } cell_ref_t;

  // Head of a list, and the successor word of the link table
  typedef struct packed {
    cell_ref_t          location;
    logic [SEQ_W-1:0]   seq;
    logic [STAMP_W-1:0] stamp;
  } link_t;

  // One (context, receive link) list
  typedef struct packed {
    logic               busy;
    link_t              head;
    logic [SLOT_W-1:0]  tail;
  } list_t;

  // Cell header fields kept per first slot
  typedef struct packed {
    logic [7:0]             payload_bytes;
    logic [7:0]             first_offset;
    logic [PKT_INDEX_W-1:0] pkt_index;
  } cell_info_t;

  // Byte stream position of a context, owned by the read side
  typedef struct packed {
    logic                     resume;
    cell_ref_t                resume_cell;
    logic [CELL_OFFSET_W-1:0] resume_offset;
    logic                     hunting;
    logic                     open;
    logic                     sop_pending;
    logic [LEN_W-1:0]         remaining;
    logic [3:0]               header_count;
    logic [HEADER_W-1:0]      header;
    logic [PKT_INDEX_W-1:0]   pkt_next;
  } stream_t;

  // ---------------------------------------------------------------------------
  // Turn tokens and read items
  // ---------------------------------------------------------------------------

  // A flush at a restart starts the stream afresh, and a kept flush hunts
  // on from the next packet index of the session that ended
  typedef enum logic [1:0] {
    TURN_NORMAL     = 2'd0,
    TURN_LOSS       = 2'd1,
    TURN_FLUSH      = 2'd2,
    TURN_FLUSH_KEEP = 2'd3
  } turn_e;

  typedef enum logic [1:0] {
    TOKEN_CELL = 2'd0,
    TOKEN_FREE = 2'd1,
    TOKEN_MARK = 2'd2,
    TOKEN_END  = 2'd3
  } token_e;

  // Walker to fetch, one per released or discarded cell
  typedef struct packed {
    token_e             kind;
    turn_e              turn;
    logic               first;
    logic               last;
    logic               stale;
    logic [CTX_W-1:0]   ctx;
    cell_ref_t          location;
  } token_t;

  typedef enum logic [1:0] {
    ITEM_SLOT = 2'd0,
    ITEM_FREE = 2'd1,
    ITEM_MARK = 2'd2,
    ITEM_END  = 2'd3
  } item_e;

  // Where the bytes of one slot lie, worked out before the parser takes it
  typedef struct packed {
    logic [CELL_OFFSET_W-1:0] base;
    logic [CELL_OFFSET_W-1:0] limit;
    logic [CELL_OFFSET_W-1:0] avail;
    logic                     hit;
    logic [CELL_OFFSET_W-1:0] first;
  } slot_view_t;

  // Fetch to parser, one per slot read or control step
  typedef struct packed {
    item_e                    kind;
    turn_e                    turn;
    logic                     first;
    logic                     last;
    logic                     stale;
    logic [CTX_W-1:0]         ctx;
    cell_ref_t                location;
    logic                     cell_first;
    logic                     second;
    logic                     resume;
    logic [SLOT_OFFSET_W-1:0] start;
    slot_view_t               view;
    stream_t                  stream;
  } item_t;

  // Parser to aligner, a byte run of one packet and its slot data
  typedef struct packed {
    logic [SLOT_OFFSET_W-1:0] rotate;
    logic [HELD_W-1:0]        held;
    logic [BEAT_CNT_W-1:0]    bytes;
    logic                     out;
    logic                     wrap;
    logic                     sop;
    logic                     eop;
    logic                     drop;
    logic [CTX_W-1:0]         ctx;
    logic [PORT_W-1:0]        egr_port;
    logic [SYSPORT_W-1:0]     src_sysport;
    logic [LEN_W-1:0]         length;
  } run_t;

  // A cell leaving the buffer, and whether a peer reset flushed it
  typedef struct packed {
    cell_ref_t                location;
    logic                     flush;
  } release_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic is_flush(turn_e turn);
    return (turn == TURN_FLUSH) || (turn == TURN_FLUSH_KEEP);
  endfunction

  // A new or reset context waits for its first packet header
  function automatic stream_t fresh_stream();
    stream_t stream;
    stream         = '0;
    stream.hunting = 1'b1;
    return stream;
  endfunction

  // The same, counting the packets it missed from the index it expects next
  function automatic stream_t hunt_stream(logic [PKT_INDEX_W-1:0] pkt_next);
    stream_t stream;
    stream          = fresh_stream();
    stream.pkt_next = pkt_next;
    return stream;
  endfunction

endpackage

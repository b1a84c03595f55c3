// =============================================================================
// tb_base.svh : DPI imports, logging, random source and frame helpers
// =============================================================================

// -----------------------------------------------------------------------------
// Sizes of the system under test
// -----------------------------------------------------------------------------

// The target measurements build the full profile with TB_FULL
`ifdef TB_FULL
localparam pk_pkg::profile_e TB_PROFILE = pk_pkg::PROFILE_FULL;
`else
localparam pk_pkg::profile_e TB_PROFILE = pk_pkg::PROFILE_REDUCED;
`endif
`ifdef TB_MESH
localparam pk_pkg::topology_e TB_TOPOLOGY = pk_pkg::TOPO_MESH;
`else
localparam pk_pkg::topology_e TB_TOPOLOGY = pk_pkg::TOPO_FABRIC;
`endif
localparam pk_pkg::build_t TB_BUILD = pk_pkg::make_build(TB_TOPOLOGY, TB_PROFILE);

// TB_THREE builds a third device on the fabric for the three-device tests
`ifdef TB_THREE
localparam int TB_DEVS         = 3;
`else
localparam int TB_DEVS         = 2;
`endif
localparam int TB_LINKS        = TB_BUILD.links;
localparam int TB_PORTS        = 32;
localparam int TB_MAX_PKT      = 9216;
localparam int TB_BEAT_BYTES   = 128;
localparam int TB_CREDIT       = 2048;
localparam int TB_CELL_PAYLOAD = 236;
localparam int TB_FE_ID        = 127;   // device id a fabric element announces
localparam int TB_XOFF_STARTS  = 6;     // packets of a port that may start after its xoff is sampled
localparam int TB_COUNT_MOD    = 4096;  // credit count of a VOQ
localparam int TB_OVERTAKE_COUNTS = 64; // credit counts an older message may trail by
localparam int TB_SETTLE_BOUND = 19000;  // lost charge retired at reset SETTLE_WAIT
localparam int TB_FRAME_W      = 2048;

// Frame types
localparam int FT_DATA  = 1;
localparam int FT_CTRL  = 2;
localparam int FT_LINK  = 3;
localparam int FT_REACH = 4;

// Control message types
localparam int MSG_FLOW_STATUS = 1;
localparam int MSG_CREDIT      = 2;
localparam int MSG_SETUP       = 3;
localparam int MSG_ACCEPT      = 4;
localparam int MSG_REFUSE      = 5;
localparam int MSG_RELEASE     = 6;
localparam int MSG_RELEASE_ACK = 7;
localparam int MSG_SYNC_REQ    = 8;
localparam int MSG_SYNC_ACK    = 9;
localparam int MSG_CREDIT_RET  = 10;
localparam int MSG_SETTLE      = 11;

// Random streams, one per agent
localparam int RS_CFG   = 0;
localparam int RS_FE    = 1;
localparam int RS_TEST  = 2;
localparam int RS_ING   = 8;    // + device
localparam int RS_EGR   = 16;   // + device
localparam int RS_XOFF  = 24;   // + device
localparam int RS_APB_EXTRA = 32;   // + device, APB masters beyond the first two

// Hash slots of the C side
localparam int HS_EGR = 0;      // + device

// -----------------------------------------------------------------------------
// DPI
// -----------------------------------------------------------------------------

import "DPI-C" function void tb_rand_seed(input int seed);
import "DPI-C" function int tb_rand_u32(input int stream);
import "DPI-C" function void tb_pkt_beat(input int uid, input int len, input int beat, output bit [1023:0] data);
import "DPI-C" function longint tb_pkt_hash(input int uid, input int len);
import "DPI-C" function void tb_hash_reset(input int slot);
import "DPI-C" function void tb_hash_beat(input int slot, input bit [1023:0] data, input int nbytes);
import "DPI-C" function longint tb_hash_get(input int slot);
import "DPI-C" function int tb_crc32(input bit [TB_FRAME_W-1:0] frame, input int nbytes);

import "DPI-C" function void pkm_dpi_init(input int devs, input int mesh, input int reduced);
import "DPI-C" function void pkm_dpi_core_reset(input int dev);
import "DPI-C" function void pkm_dpi_apb_write(input int dev, input int addr, input int data, input int strb);
import "DPI-C" function void pkm_dpi_table_refused(input int dev);
import "DPI-C" function int pkm_dpi_expect_read(input int dev, input int addr, output int value);
import "DPI-C" function int pkm_dpi_addr_listed(input int addr);
import "DPI-C" function int pkm_dpi_reg(input int dev, input int addr);
import "DPI-C" function int pkm_dpi_table(input int dev, input int table_id, input int entry);
import "DPI-C" function int pkm_dpi_predict(input int dev, input longint tuser, input int len, output int count);
import "DPI-C" function int pkm_dpi_predict_with(input int dev, input longint tuser, input int len, input int group_entry,
                                                 output int count);
import "DPI-C" function void pkm_dpi_replica(input int index, output int dst_dev, output int port, output int tc,
                                            output int src_sysport, output int voq);

// Prediction outcomes of the model
localparam int PKM_DELIVER       = 0;
localparam int PKM_DROP_UNMAPPED = 1;
localparam int PKM_DROP_MC_EMPTY = 2;
localparam int PKM_DROP_OVERSIZE = 3;

// -----------------------------------------------------------------------------
// Logging and the result line
// -----------------------------------------------------------------------------

class tb_log;
  static string test_name = "none";
  static int    seed = 0;
  static int    errors = 0;
  static int    max_errors = 1;
  static string first_error = "";
  static longint cycle = 0;
  static bit    verbose = 0;
  static bit    done = 0;

  static function void info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  static function void note(string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  // The first error names the failure. The run stops once max_errors are seen.
  static function void error(string msg);
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors >= max_errors) finish();
  endfunction

  static function void finish();
    if (done) return;
    done = 1;
    if (errors == 0) $display("PASS %s seed=%0d", test_name, seed);
    else $display("FAIL %s seed=%0d: %s", test_name, seed, first_error);
    $finish;
  endfunction
endclass

// Figures of the xoff bound check at the ports, kept by tb_top
class tb_xoff_stats;
  static int episodes = 0;
  static int starts = 0;
  static int last_beat = 0;
  static int last_cycle = 0;
endclass

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------

class tb_rng;
  int stream;

  function new(int stream_id);
    stream = stream_id;
  endfunction

  function int unsigned u32();
    return int'(tb_rand_u32(stream));
  endfunction

  // Uniform in [lo, hi]
  function int range(int lo, int hi);
    int unsigned span;
    if (hi <= lo) return lo;
    span = int'(hi - lo + 1);
    return lo + int'(u32() % span);
  endfunction

  function bit chance(int permille);
    return (u32() % 1000) < permille;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Link frames
// -----------------------------------------------------------------------------

typedef bit [TB_FRAME_W-1:0] frame_bits_t;

typedef struct {
  frame_bits_t data;
  int          words;
  int          kind;
  longint      ready;     // cycle from which it may be sent
  bit          corrupt;   // flip a payload byte on the wire
  int          seq;       // data cells: sequence, for the stream checker
  int          src_dev;
  int          dst_dev;
} frame_t;

function automatic int frame_byte(frame_bits_t f, int k);
  return int'(f[8*k +: 8]);
endfunction

function automatic bit frame_length_ok(int kind, int words);
  case (kind)
    FT_DATA:  return words >= 4 && words <= 16;
    FT_CTRL:  return words == 4;
    FT_LINK:  return words == 1;
    FT_REACH: return words == 4;
    default:  return 0;
  endcase
endfunction

function automatic bit [31:0] frame_crc(frame_bits_t f, int words);
  return 32'(tb_crc32(f, 16 * words - 4));
endfunction

// The CRC is stored least significant byte first in the last four bytes
function automatic frame_bits_t frame_seal(frame_bits_t f, int words);
  bit [31:0] crc;
  crc = frame_crc(f, words);
  f[8*(16*words-4) +: 32] = crc;
  return f;
endfunction

function automatic bit frame_crc_ok(frame_bits_t f, int words);
  return f[8*(16*words-4) +: 32] == frame_crc(f, words);
endfunction

// Cell header fields, from their byte positions
function automatic int hdr_src(frame_bits_t f);      return int'(f[22:16]);   endfunction
function automatic int hdr_dst(frame_bits_t f);      return int'(f[30:24]);   endfunction
function automatic int hdr_tc(frame_bits_t f);       return int'(f[34:32]);   endfunction
function automatic int hdr_seq(frame_bits_t f);      return int'(f[53:40]);   endfunction
function automatic int hdr_epoch(frame_bits_t f);    return int'(f[55:54]);   endfunction
function automatic int hdr_first(frame_bits_t f);    return int'(f[63:56]);   endfunction
function automatic int hdr_pkt_index(frame_bits_t f); return int'(f[79:64]);  endfunction
function automatic int hdr_flags(frame_bits_t f);    return int'(f[87:80]);   endfunction
function automatic int hdr_payload(frame_bits_t f);  return int'(f[95:88]);   endfunction

function automatic longint fnv_byte(longint h, int b);
  return (h ^ longint'(b & 8'hFF)) * 64'h0000_0100_0000_01B3;
endfunction

localparam longint FNV_BASIS = 64'hCBF2_9CE4_8422_2325;

function automatic string hex_frame(frame_bits_t f, int words);
  string s;
  s = "";
  for (int w = 0; w < words; w++) s = {s, $sformatf(" w%0d=%032h", w, f[128*w +: 128])};
  return s;
endfunction

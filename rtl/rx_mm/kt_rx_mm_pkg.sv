// Types shared by the receive MAC Merge submodules.
package kt_rx_mm_pkg;
  import kt_pkg::*;

  // SIZES
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned XGMII_W = 72;  // 64 data and 8 control bits
  localparam int unsigned STAMP_W = $bits(stamp_t);
  localparam int unsigned FIFO_W = XGMII_W + STAMP_W;  // the stamp rides with a start word
  localparam int unsigned COUNT_W = 4;  // 0 to 8 octets
  localparam int unsigned TAIL_W = 4;  // 0 to 12 octets held at an mPacket end
  localparam int unsigned MPACKET_W = 11;  // mPacket octets after the delimiter, saturating
  localparam int unsigned CHECK_OCTETS = 4;
  localparam int unsigned MAX_STORED = MAX_FRAME_OCTETS - CHECK_OCTETS;
  localparam int unsigned MIN_STORED = MIN_FRAME_OCTETS - CHECK_OCTETS;
  localparam int unsigned VERIFY_MPACKET_OCTETS = VERIFY_DATA_OCTETS + CHECK_OCTETS;
  localparam int unsigned HEARTBEAT_W = 3;  // receive clock divider, top bit crosses
  localparam int unsigned CLOCK_TIMEOUT_W = 8;  // core cycles without a heartbeat edge
  localparam int unsigned FAULT_COLUMNS = 128;  // columns that clear a link fault
  localparam int unsigned FAULT_SEQUENCES = 4;  // sequences that set a link fault
  localparam int unsigned GAP_W = 8;
  localparam int unsigned RUN_W = 3;

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Reader tokens, one per core cycle at most
  typedef enum logic [2:0] {
    TOKEN_START   = 3'd0,  // word with /S/, preamble and delimiter
    TOKEN_DATA    = 3'd1,  // eight data octets
    TOKEN_PART    = 3'd2,  // first half of an end word with five or more data octets
    TOKEN_END     = 3'd3,  // last data octets of the mPacket, or an error end
    TOKEN_DISCARD = 3'd4   // input stopped: close the reassembly
  } token_kind_e;

  typedef enum logic [1:0] {
    END_TERMINATE = 2'd0,
    END_CODE      = 2'd1,  // /E/ or another control character, or /S/ inside the mPacket
    END_ABORT     = 2'd2   // receive reset, rx_enable low or receive clock lost
  } end_kind_e;

  // A start token with END_CODE has a control character after /S/.
  typedef struct packed {
    logic               valid;
    token_kind_e        kind;
    end_kind_e          end_kind;
    logic [COUNT_W-1:0] count;     // data octets of the word
    logic [WORD_W-1:0]  data;
  } token_t;

  // Where the current mPacket goes
  typedef enum logic [2:0] {
    ROUTE_DROP     = 3'd0,
    ROUTE_EXPRESS  = 3'd1,
    ROUTE_PMAC     = 3'd2,
    ROUTE_VERIFY   = 3'd3,
    ROUTE_RESPONSE = 3'd4
  } route_e;

  // Decode stage to the check stages
  typedef struct packed {
    logic               valid;
    route_e             route;
    logic               crc_init;       // new frame: CRC from its initial value
    logic               close_pmac;     // end the open reassembly as RX_ASSEMBLY first
    logic               smd_error;
    logic               fragment;       // delimiter is SMD-C
    logic               last;           // mPacket end or early frame end
    logic               forced;         // early end, status decided here
    rx_status_e         forced_status;
    end_kind_e          end_kind;
    logic               check_ok;       // four check octets present
    logic [31:0]        check;          // held octets, octet 0 in bits 7:0
    logic               short_mpacket;  // mPacket under the minimum fragment
    logic               runt;           // frame under the minimum with this end as its FCS
    logic               reassembled;    // the pMAC frame spans more than one mPacket
    logic               nonzero;        // verify or response mPacket carries a nonzero octet
    logic               verify_size;    // mPacket of exactly 60 octets and the check
    logic [COUNT_W-1:0] count;          // octets released
    logic [WORD_W-1:0]  data;
  } release_t;

  // Outcome of the check stages for the output stage
  typedef enum logic [1:0] {
    ACTION_PASS  = 2'd0,  // octets only
    ACTION_END   = 2'd1,  // frame ends with the status
    ACTION_CLOSE = 2'd2   // pMAC reassembly discarded, carried octets flushed
  } action_e;

  typedef struct packed {
    logic               valid;
    route_e             route;
    action_e            action;
    rx_status_e         status;       // with ACTION_END
    logic               start;        // new frame on the route's context
    logic               close_pmac;   // open reassembly discarded before anything else
    logic               smd_error;
    logic               fragment;
    logic               reassembled;
    logic               verify;
    logic               response;
    logic [COUNT_W-1:0] count;
    logic [WORD_W-1:0]  data;
  } outcome_t;

endpackage

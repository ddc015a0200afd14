// Shared widths, field positions, states and codes of the block.

// Every unit includes the whole table and uses a few of its entries.
/* verilator lint_off UNUSEDPARAM */

// DATAPATH
localparam BRU_DATA_W = 256;
localparam BRU_DATA_BYTES = 32;
localparam BRU_DATA_BYTES_LOG2 = 5;
localparam BRU_LINK_W = 64;
localparam BRU_LINK_BYTES = 8;
localparam BRU_MAC_W = 64;
localparam BRU_MAC_BYTES = 8;

// PROTOCOL WIDTHS
localparam BRU_SEQ_W = 32;
localparam BRU_EPOCH_W = 8;
localparam BRU_DEST_W = 5;
localparam BRU_STREAM_W = 6;
localparam BRU_PORT_W = 2;
localparam BRU_LEN_W = 14;  // payload and frame lengths in bytes
localparam BRU_EVENT_W = 32;
localparam BRU_OFFSET_W = 32;
localparam BRU_CSUM_W = 16;
localparam BRU_TIME_W = 32;  // microseconds
localparam BRU_RETRY_W = 4;
localparam BRU_SLOT_W = 14;
localparam BRU_POS_W = 14;  // frame-state RAM entry index
localparam BRU_BITMAP_W = 64;
localparam BRU_AXI_ADDR_W = 40;
localparam BRU_AXI_ID_W = 4;

// FRAME SIZES
localparam BRU_HDR_BYTES = 32;  // transport header
localparam BRU_WIRE_OVERHEAD = 98;  // preamble, Ethernet, IPv4, UDP, transport, FCS, gap
localparam BRU_MIN_PAYLOAD = 64;
localparam BRU_MAX_PAYLOAD = 8940;  // 9000-byte IPv4 MTU less IPv4, UDP and transport headers
localparam BRU_MAX_PAYLOAD_WORDS = 280;  // 256-bit words
localparam BRU_META_BYTES = 32;  // metadata word at the head of a DRAM slot

// TRANSPORT HEADER BYTES (network order, offset from the start of the UDP payload)
localparam BRU_HDR_TYPE = 0;  // version in [7:4], type in [3:0]
localparam BRU_HDR_FLAGS = 1;
localparam BRU_HDR_DEST = 2;
localparam BRU_HDR_EPOCH = 3;
localparam BRU_HDR_STREAM = 4;
localparam BRU_HDR_RETRIES = 5;
localparam BRU_HDR_LENGTH = 6;  // 2 bytes, payload length
localparam BRU_HDR_SEQ = 8;  // 4 bytes
localparam BRU_HDR_BASE = 12;  // 4 bytes
localparam BRU_HDR_EVENT = 16;  // 4 bytes
localparam BRU_HDR_OFFSET = 20;  // 4 bytes, fragment offset in the event
localparam BRU_HDR_TIME = 24;  // 4 bytes, microsecond timestamp
localparam BRU_HDR_RESERVED = 28;  // 4 bytes, zero

localparam BRU_VERSION = 4'h1;
localparam BRU_TYPE_DATA = 4'h1;
localparam BRU_TYPE_ACK = 4'h2;

// header and metadata flags
localparam BRU_FLAG_FIRST = 0;
localparam BRU_FLAG_LAST = 1;
localparam BRU_FLAG_TRUNC = 2;  // event truncated at ingress
localparam BRU_FLAG_ERROR = 3;  // event closed with TUSER error
localparam BRU_FLAG_RETX = 4;  // retransmission
localparam BRU_FLAGS_W = 8;

// ACK BYTES (network order, offset from the start of the UDP payload)
localparam BRU_ACK_TYPE = 0;
localparam BRU_ACK_FLAGS = 1;
localparam BRU_ACK_DEST = 2;
localparam BRU_ACK_EPOCH = 3;
localparam BRU_ACK_CUM = 4;  // 4 bytes, first sequence number not yet received
localparam BRU_ACK_TRIGGER = 8;  // 4 bytes
localparam BRU_ACK_BITMAP = 12;  // 8 bytes, bit i (LSB first) is frame trigger - i
localparam BRU_ACK_ECHO = 20;  // 4 bytes, timestamp of the triggering frame
localparam BRU_ACK_BYTES = 32;  // last 8 bytes reserved, zero

// METADATA WORD FIELDS (bit positions in the 256-bit word, LSB first)
// The same word heads a DRAM slot, and is the frame descriptor in the
// new-frame and retransmit queues.
localparam BRU_META_SEQ_LSB = 0;  // 32 bits
localparam BRU_META_EPOCH_LSB = 32;  // 8 bits, epoch the frame is sent under
localparam BRU_META_DEST_LSB = 40;  // 5 bits in a byte
localparam BRU_META_STREAM_LSB = 48;  // 6 bits in a byte
localparam BRU_META_FLAGS_LSB = 56;  // 8 bits
localparam BRU_META_LENGTH_LSB = 64;  // 14 bits in 16, payload length
localparam BRU_META_CSUM_LSB = 80;  // 16 bits, one's-complement payload sum
localparam BRU_META_EVENT_LSB = 96;  // 32 bits
localparam BRU_META_OFFSET_LSB = 128;  // 32 bits
localparam BRU_META_SLOT_LSB = 160;  // 14 bits in 16
localparam BRU_META_POS_LSB = 176;  // 14 bits in 16, frame-state position
localparam BRU_META_RETRIES_LSB = 192;  // 4 bits in 8, zero in DRAM
// bits 255:200 are zero

// FRAME-STATE ENTRY
localparam BRU_FS_FREE = 2'd0;
localparam BRU_FS_INFLIGHT = 2'd1;
localparam BRU_FS_ACKED = 2'd2;
localparam BRU_FS_NOCOPY = 2'd3;
localparam BRU_FS_STATE_W = 2;

// RETRANSMISSION READ-AHEAD
localparam BRU_READ_AHEAD_US = 2;  // timer firing to retransmission deadline
localparam BRU_DEADLINE_W = 4;  // deadline bits carried, TIME_US bits 3:0
localparam BRU_RETX_INDEX_W = 2;  // retransmit queue entry of a port

// AXI RESPONSES
localparam BRU_RESP_OKAY = 2'b00;
localparam BRU_RESP_EXOKAY = 2'b01;
localparam BRU_RESP_SLVERR = 2'b10;
localparam BRU_RESP_DECERR = 2'b11;

/* verilator lint_on UNUSEDPARAM */

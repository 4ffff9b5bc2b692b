// olive_bsp shared definitions: the frame record, field codes, error and fault-confinement kinds,
// transmit status codes and the protocol constants of ISO 11898-1 classical frames.
package olive_bsp_pkg;

  // CAN line levels
  localparam logic RECESSIVE = 1'b1;
  localparam logic DOMINANT = 1'b0;

  // Frame record widths. The base identifier is id[28:18], the extension id[17:0].
  localparam int ID_W = 29;
  localparam int BASE_ID_W = 11;
  localparam int EXT_ID_W = 18;
  localparam int DLC_W = 4;
  localparam int DATA_BYTES_MAX = 8;
  localparam int BYTE_W = 8;
  // The data field's longest length, for the benches' models; the RTL counts it in the bit counter
  /* verilator lint_off UNUSEDPARAM */
  localparam int DATA_BITS_MAX = DATA_BYTES_MAX * BYTE_W;
  /* verilator lint_on UNUSEDPARAM */

  // Bit counter: wide enough for the 64 data bits
  localparam int INDEX_W = 6;
  // Arbitration-lost position: 0 .. 31 over ID, SRR/RTR, IDE, extension ID, RTR
  localparam int ARB_POS_W = 5;

  // CRC-15: x^15 + x^14 + x^10 + x^8 + x^7 + x^4 + x^3 + 1, initial value 0
  localparam int CRC_W = 15;
  localparam logic [CRC_W-1:0] CRC_POLY = 15'h4599;
  localparam logic [CRC_W-1:0] CRC_INIT = 15'h0000;

  // Field lengths in bits. The one-bit fields are named for the benches' models: the protocol
  // FSM steps through them by field code, so the RTL never reads their lengths.
  /* verilator lint_off UNUSEDPARAM */
  localparam int SRR_RTR_BITS = 1;
  localparam int IDE_BITS = 1;
  localparam int RESERVED_BITS = 1;
  localparam int CRC_DELIM_BITS = 1;
  localparam int ACK_SLOT_BITS = 1;
  localparam int ACK_DELIM_BITS = 1;
  /* verilator lint_on UNUSEDPARAM */
  localparam int EOF_BITS = 7;
  localparam int INTERMISSION_BITS = 3;
  localparam int SUSPEND_BITS = 8;
  localparam int FLAG_BITS = 6;
  localparam int DELIM_BITS = 8;
  localparam int INTEGRATION_BITS = 11;
  localparam int IDLE_RUN_BITS = 11;

  // Stuffing: a stuff bit after five equal bits; a sixth equal bit is a stuff error
  localparam int STUFF_WIDTH = 5;

  // Dominant bits tolerated after a flag, and the length of each further sequence that counts
  localparam int DOMINANT_TOLERATED = 7;
  localparam int DOMINANT_SEQUENCE = 8;

  // Frame record: the identifier with the base identifier in id[28:18], the DLC as received,
  // data[0] is the first data byte on the bus, each byte most significant bit first
  typedef struct packed {
    logic [ID_W-1:0] id;
    logic ide;
    logic rtr;
    logic [DLC_W-1:0] dlc;
    logic [DATA_BYTES_MAX-1:0][BYTE_W-1:0] data;
  } frame_t;

  // Record width for the benches and an integrator's host bus; the RTL uses frame_t itself
  /* verilator lint_off UNUSEDPARAM */
  localparam int FRAME_W = $bits(frame_t);
  /* verilator lint_on UNUSEDPARAM */

  // Field codes: the field of the current frame bit (the bit counter counts within it)
  typedef enum logic [4:0] {
    FLD_INTEGRATE    = 5'd0,
    FLD_IDLE         = 5'd1,
    FLD_SOF          = 5'd2,
    FLD_ID_A         = 5'd3,
    FLD_SRR_RTR      = 5'd4,
    FLD_IDE          = 5'd5,
    FLD_ID_B         = 5'd6,
    FLD_RTR          = 5'd7,
    FLD_R1           = 5'd8,
    FLD_R0           = 5'd9,
    FLD_DLC          = 5'd10,
    FLD_DATA         = 5'd11,
    FLD_CRC          = 5'd12,
    FLD_CRC_DELIM    = 5'd13,
    FLD_ACK_SLOT     = 5'd14,
    FLD_ACK_DELIM    = 5'd15,
    FLD_EOF          = 5'd16,
    FLD_INTERMISSION = 5'd17,
    FLD_SUSPEND      = 5'd18,
    FLD_ERR_FLAG     = 5'd19,
    FLD_ERR_WAIT     = 5'd20,
    FLD_ERR_DELIM    = 5'd21,
    FLD_OVL_FLAG     = 5'd22,
    FLD_OVL_WAIT     = 5'd23,
    FLD_OVL_DELIM    = 5'd24,
    FLD_BUS_OFF      = 5'd25
  } field_e;

  // Error kinds of ISO 11898-1 error detection
  typedef enum logic [2:0] {
    ERR_NONE  = 3'd0,
    ERR_BIT   = 3'd1,
    ERR_STUFF = 3'd2,
    ERR_CRC   = 3'd3,
    ERR_FORM  = 3'd4,
    ERR_ACK   = 3'd5
  } err_kind_e;

  // Fault-confinement events for the error-counter companion
  typedef enum logic [2:0] {
    FC_NONE       = 3'd0,
    FC_TX_ERROR   = 3'd1,
    FC_RX_ERROR   = 3'd2,
    FC_RX_ERROR_8 = 3'd3,
    FC_TX_SUCCESS = 3'd4,
    FC_RX_SUCCESS = 3'd5,
    FC_IDLE_11    = 3'd6
  } fc_kind_e;

  // Transmit status, one per request
  typedef enum logic [1:0] {
    TXS_SENT    = 2'd0,
    TXS_LOST    = 2'd1,
    TXS_ERROR   = 2'd2,
    TXS_ABORTED = 2'd3
  } tx_status_e;

endpackage

// CRC-16 of a slot (bytes 0 to 29) as one XOR tree per bit
module hsk_tx_crc16
  import hsk_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // bytes 30 and 31 hold the CRC itself
    input  logic [SlotW-1:0] slot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [     15:0] crc_o
);

  localparam int unsigned MsgBits = CrcBytes * 8;

  typedef logic [15:0][MsgBits-1:0] rows_t;

  // The CRC is linear, so every bit is the XOR of a fixed set of message bits and a term from the
  // initial value. We take the sets from the serial definition at elaboration, which gives
  // balanced trees instead of the bit-serial chain.
  function automatic rows_t crc_rows();
    rows_t rows;
    logic [SlotW-1:0] one_hot;
    logic [15:0] column;
    rows = '0;
    for (int unsigned k = 0; k < MsgBits; k++) begin
      one_hot = '0;
      one_hot[k] = 1'b1;
      column = crc16_slot(one_hot) ^ crc16_slot('0);
      for (int unsigned i = 0; i < 16; i++) rows[i][k] = column[i];
    end
    return rows;
  endfunction

  localparam rows_t Rows = crc_rows();
  localparam logic [15:0] InitTerm = crc16_slot('0);

  for (genvar i = 0; i < 16; i++) begin : gen_bit
    assign crc_o[i] = InitTerm[i] ^ (^(slot_i[MsgBits-1:0] & Rows[i]));
  end

endmodule

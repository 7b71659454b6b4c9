// hsiao (39,32) code, with columns of weight 3 for the data and weight 1 for
// the check bits, so a single error gives an odd syndrome equal to its column
// and a double error an even, non-zero one
module ep_lockstep_secded
  import ep_lockstep_pkg::*;
(
    input  data_t                  data_i,
    input  logic  [SlotCheckW-1:0] check_i,
    output logic  [SlotCheckW-1:0] check_o,
    output data_t                  data_o,
    output logic                   corrected_o,
    output logic                   uncorrectable_o
);

  // data bit i takes part in check bit r when Column[i][r] is set. Three of
  // the 35 weight-3 columns are left out to even the row weights at 13 and 14.
  localparam logic [SlotCheckW-1:0] Column[DataW] = '{
      7'b0001011,
      7'b0010011,
      7'b0100011,
      7'b1000011,
      7'b0001101,
      7'b0010101,
      7'b0100101,
      7'b1000101,
      7'b0101001,
      7'b1001001,
      7'b0110001,
      7'b1010001,
      7'b1100001,
      7'b0001110,
      7'b0010110,
      7'b0100110,
      7'b1000110,
      7'b0011010,
      7'b0101010,
      7'b1001010,
      7'b0110010,
      7'b1010010,
      7'b0011100,
      7'b0101100,
      7'b1001100,
      7'b0110100,
      7'b1010100,
      7'b1100100,
      7'b0111000,
      7'b1011000,
      7'b1101000,
      7'b1110000
  };

  // check bits
  always_comb begin
    check_o = '0;
    for (int i = 0; i < DataW; i++) begin
      if (data_i[i]) begin
        check_o = check_o ^ Column[i];
      end
    end
  end

  // syndrome and correction
  logic [SlotCheckW-1:0] syndrome;
  logic [     DataW-1:0] flip;
  logic                  check_single;

  assign syndrome = check_o ^ check_i;

  always_comb begin
    for (int i = 0; i < DataW; i++) begin
      flip[i] = (syndrome == Column[i]);
    end
  end

  assign check_single = $onehot(syndrome);
  assign data_o = data_i ^ flip;
  assign corrected_o = |flip || check_single;
  assign uncorrectable_o = (syndrome != '0) && !corrected_o;

endmodule

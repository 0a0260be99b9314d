// SECDED decoder

module mtm_secded_dec #(
    parameter integer DATA_W  = 64,
    parameter integer CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-1:0] check,
    output wire [ DATA_W-1:0] data_out,
    output wire               single_error,
    output wire               double_error
);

  localparam integer HAMMING_W = CHECK_W - 1;
  localparam integer LAST_INDEX = DATA_W + HAMMING_W;
  localparam [HAMMING_W-1:0] LAST_POSITION = LAST_INDEX[HAMMING_W-1:0];

  // Same position map as the encoder
  function [HAMMING_W-1:0] data_position(input integer bit_index);
    integer position;
    integer found;
    begin
      position = 2;
      found = -1;
      while (found < bit_index) begin
        position = position + 1;
        if ((position & (position - 1)) != 0) begin
          found = found + 1;
        end
      end
      data_position = position[HAMMING_W-1:0];
    end
  endfunction

  function [DATA_W-1:0] cover_mask(input integer check_index);
    integer bit_index;
    reg [HAMMING_W-1:0] position;
    begin
      cover_mask = {DATA_W{1'b0}};
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
        position = data_position(bit_index);
        cover_mask[bit_index] = ((position >> check_index) & 1) != 0;
      end
    end
  endfunction

  wire [HAMMING_W-1:0] syndrome;
  wire                 parity_error = ^{data, check};
  wire                 syndrome_zero = (syndrome == {HAMMING_W{1'b0}});
  wire                 syndrome_valid;

  genvar index;
  generate
    // Every syndrome names a position when the code fills its last power of two
    if (LAST_INDEX == (1 << HAMMING_W) - 1) begin : g_full
      assign syndrome_valid = 1'b1;
    end else begin : g_short
      assign syndrome_valid = (syndrome <= LAST_POSITION);
    end

    for (index = 0; index < HAMMING_W; index = index + 1) begin : g_syndrome
      localparam [DATA_W-1:0] COVER = cover_mask(index);
      assign syndrome[index] = check[index] ^ (^(data & COVER));
    end

    // Flip the data bit that the syndrome names
    for (index = 0; index < DATA_W; index = index + 1) begin : g_correct
      localparam [HAMMING_W-1:0] POSITION = data_position(index);
      assign data_out[index] = data[index] ^ (parity_error && syndrome == POSITION);
    end
  endgenerate

  // A syndrome past the last position can only come from three or more flips
  assign single_error = parity_error && syndrome_valid;
  assign double_error = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_valid);

endmodule

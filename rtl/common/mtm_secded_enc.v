// SECDED encoder

module mtm_secded_enc #(
    parameter integer DATA_W  = 64,
    parameter integer CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  localparam integer HAMMING_W = CHECK_W - 1;

  // Data bit i sits at the (i+1)-th codeword position that is not a power of two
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

  function [DATA_W-1:0] cover_mask(input integer check_bit);
    integer bit_index;
    reg [HAMMING_W-1:0] position;
    begin
      cover_mask = {DATA_W{1'b0}};
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
        position = data_position(bit_index);
        cover_mask[bit_index] = ((position >> check_bit) & 1) != 0;
      end
    end
  endfunction

  wire [HAMMING_W-1:0] hamming;

  genvar check_index;
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_check
      localparam [DATA_W-1:0] COVER = cover_mask(check_index);
      assign hamming[check_index] = ^(data & COVER);
    end
  endgenerate

  assign check = {^{data, hamming}, hamming};

endmodule

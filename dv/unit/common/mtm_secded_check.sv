// SECDED check for one data width

module mtm_secded_check #(
    parameter integer DATA_W       = 8,
    parameter integer WORDS        = 0,
    parameter integer DOUBLE_FLIPS = 0
) (
    output reg     done,
    output integer errors
);

  localparam integer CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1) + 1;
  localparam integer CODE_W = DATA_W + CHECK_W;

  reg  [ DATA_W-1:0] data;
  wire [CHECK_W-1:0] check;
  reg  [ CODE_W-1:0] flip;
  wire [ DATA_W-1:0] data_out;
  wire               single_error;
  wire               double_error;

  mtm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  mtm_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data        (data ^ flip[DATA_W-1:0]),
      .check       (check ^ flip[CODE_W-1:DATA_W]),
      .data_out    (data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

  // Expect the data back with the flags that the number of flips calls for
  task automatic expect_result(input integer flips);
    begin
      #1;
      if ((flips < 2 && data_out !== data) || single_error !== (flips == 1) ||
          double_error !== (flips == 2)) begin
        if (errors < 10) begin
          $error("width %0d data %h flip %h: out %h single %b double %b", DATA_W, data, flip,
                 data_out, single_error, double_error);
        end
        errors = errors + 1;
      end
    end
  endtask

  integer word;
  integer first;
  integer second;
  integer total_words;
  integer draw;
  integer minimum_check;
  integer checked;

  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    flip = '0;
    data = '0;

    // Compare the check width with the smallest that works
    minimum_check = 1;
    while ((1 << minimum_check) < DATA_W + minimum_check + 1) begin
      minimum_check = minimum_check + 1;
    end
    if (CHECK_W != minimum_check + 1) begin
      $error("width %0d uses %0d check bits, expected %0d", DATA_W, CHECK_W, minimum_check + 1);
      errors = errors + 1;
    end

    total_words = (WORDS == 0) ? (1 << DATA_W) : WORDS;
    for (word = 0; word < total_words; word = word + 1) begin
      data = (WORDS == 0) ? word : {$urandom, $urandom, $urandom};
      if (word == 1 && WORDS != 0) data = {DATA_W{1'b1}};
      flip = '0;
      expect_result(0);

      // Flip every single bit
      for (first = 0; first < CODE_W; first = first + 1) begin
        flip = '0;
        flip[first] = 1'b1;
        expect_result(1);
      end

      // Flip every pair, or a random sample of pairs
      if (DOUBLE_FLIPS == 0) begin
        for (first = 0; first < CODE_W; first = first + 1) begin
          for (second = first + 1; second < CODE_W; second = second + 1) begin
            flip = '0;
            flip[first] = 1'b1;
            flip[second] = 1'b1;
            expect_result(2);
          end
        end
      end else begin
        for (draw = 0; draw < DOUBLE_FLIPS; draw = draw + 1) begin
          first = $urandom % CODE_W;
          second = (first + 1 + $urandom % (CODE_W - 1)) % CODE_W;
          flip = '0;
          flip[first] = 1'b1;
          flip[second] = 1'b1;
          expect_result(2);
        end
      end
      checked = checked + 1;
    end
    $display("mtm_secded_tb: width %0d, %0d check bits, %0d words, %0d errors", DATA_W, CHECK_W,
             checked, errors);
    done = 1'b1;
  end

endmodule

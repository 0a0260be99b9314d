// SECDED encoder and decoder test

module mtm_secded_tb;

  localparam integer WIDTHS = 9;

  wire    [WIDTHS-1:0] done;
  integer              errors[0:WIDTHS-1];
  integer              total;
  integer              index;

  // Exhaustive over data and flips for small widths
  mtm_secded_check #(
      .DATA_W(1)
  ) u_w1 (
      .done  (done[0]),
      .errors(errors[0])
  );
  mtm_secded_check #(
      .DATA_W(4)
  ) u_w4 (
      .done  (done[1]),
      .errors(errors[1])
  );
  mtm_secded_check #(
      .DATA_W(8)
  ) u_w8 (
      .done  (done[2]),
      .errors(errors[2])
  );
  mtm_secded_check #(
      .DATA_W(11)
  ) u_w11 (
      .done  (done[3]),
      .errors(errors[3])
  );

  // Random words, every single flip and every pair, for table widths
  mtm_secded_check #(
      .DATA_W(22),
      .WORDS (300)
  ) u_w22 (
      .done  (done[4]),
      .errors(errors[4])
  );
  mtm_secded_check #(
      .DATA_W(49),
      .WORDS (200)
  ) u_w49 (
      .done  (done[5]),
      .errors(errors[5])
  );
  mtm_secded_check #(
      .DATA_W(57),
      .WORDS (200)
  ) u_w57 (
      .done  (done[6]),
      .errors(errors[6])
  );
  mtm_secded_check #(
      .DATA_W(64),
      .WORDS (200)
  ) u_w64 (
      .done  (done[7]),
      .errors(errors[7])
  );

  // Random pairs on many words
  mtm_secded_check #(
      .DATA_W(64),
      .WORDS(3000),
      .DOUBLE_FLIPS(64)
  ) u_w64_random (
      .done  (done[8]),
      .errors(errors[8])
  );

  initial begin
    $display("mtm_secded_tb: checking widths 1, 4, 8, 11, 22, 49, 57 and 64");
    wait (&done);
    total = 0;
    for (index = 0; index < WIDTHS; index = index + 1) begin
      total = total + errors[index];
    end
    if (total != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

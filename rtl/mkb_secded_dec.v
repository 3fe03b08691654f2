// Markab-NTB SECDED (72,64) decoder

module mkb_secded_dec (
    input  wire [63:0] data,
    input  wire [ 7:0] check,
    output wire [63:0] data_out,
    output wire        single_err,
    output wire        double_err
);

  localparam [63:0] H0 = 64'hF1000000001FFFFF;
  localparam [63:0] H1 = 64'hE300000FFFE0003F;
  localparam [63:0] H2 = 64'hC7003FF003E007C1;
  localparam [63:0] H3 = 64'h8F0FC0F03C207842;
  localparam [63:0] H4 = 64'h1F71C711C4438884;
  localparam [63:0] H5 = 64'h3EB65926488C9108;
  localparam [63:0] H6 = 64'h7CDAAA4A91152210;
  localparam [63:0] H7 = 64'hF8ED348D221A4420;

  wire [ 7:0] expected;
  wire [ 7:0] syndrome;
  wire [63:0] flip;
  wire        check_bit_err;

  mkb_secded_enc u_enc (
      .data (data),
      .check(expected)
  );

  assign syndrome = expected ^ check;

  // Match the syndrome against every data column
  genvar d;
  generate
    for (d = 0; d < 64; d = d + 1) begin : g_col
      assign flip[d] = (syndrome == {H7[d], H6[d], H5[d], H4[d], H3[d], H2[d], H1[d], H0[d]});
    end
  endgenerate

  // A one-hot syndrome is an error in a check bit
  assign check_bit_err = (syndrome != 8'd0) && ((syndrome & (syndrome - 8'd1)) == 8'd0);

  assign data_out = data ^ flip;
  assign single_err = (|flip) || check_bit_err;
  assign double_err = (syndrome != 8'd0) && !single_err;

endmodule

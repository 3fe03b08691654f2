// Markab-NTB SECDED (72,64) encoder

module mkb_secded_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);

  // Hsiao code rows: all 56 weight-3 columns and 8 weight-5 columns, 26 ones per row
  localparam [63:0] H0 = 64'hF1000000001FFFFF;
  localparam [63:0] H1 = 64'hE300000FFFE0003F;
  localparam [63:0] H2 = 64'hC7003FF003E007C1;
  localparam [63:0] H3 = 64'h8F0FC0F03C207842;
  localparam [63:0] H4 = 64'h1F71C711C4438884;
  localparam [63:0] H5 = 64'h3EB65926488C9108;
  localparam [63:0] H6 = 64'h7CDAAA4A91152210;
  localparam [63:0] H7 = 64'hF8ED348D221A4420;

  assign check[0] = ^(data & H0);
  assign check[1] = ^(data & H1);
  assign check[2] = ^(data & H2);
  assign check[3] = ^(data & H3);
  assign check[4] = ^(data & H4);
  assign check[5] = ^(data & H5);
  assign check[6] = ^(data & H6);
  assign check[7] = ^(data & H7);

endmodule

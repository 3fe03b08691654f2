// Transmit credit check

module mkb_order_credit #(
    parameter WIDTH = 8
) (
    input  wire [WIDTH-1:0] limit,
    input  wire [WIDTH-1:0] consumed,
    input  wire [WIDTH-1:0] need_quot,
    input  wire             need_rem,
    input  wire             infinite,
    output wire             ok
);

  wire [WIDTH-1:0] term_consumed;
  wire [WIDTH-1:0] term_need;
  wire [WIDTH-1:0] save_sum;
  wire [WIDTH-1:0] save_carry;
  wire [WIDTH-1:0] room;

  // Room left after the TLP, limit - consumed - (need_quot + need_rem)
  // The two's complement ones of both subtrahends and the 1 - need_rem
  // correction ride in the free carry slot and the adder carry-in, so the
  // check is one carry-save stage and one add.
  assign term_consumed = ~consumed;
  assign term_need = ~need_quot;
  assign save_sum = limit ^ term_consumed ^ term_need;
  assign save_carry = {
    (limit[WIDTH-2:0] & term_consumed[WIDTH-2:0])
        | (limit[WIDTH-2:0] & term_need[WIDTH-2:0])
        | (term_consumed[WIDTH-2:0] & term_need[WIDTH-2:0]),
    1'b1
  };
  assign room = save_sum + save_carry + {{(WIDTH - 1) {1'b0}}, ~need_rem};

  // Accept a room of at most half the range
  assign ok = infinite | ~room[WIDTH-1] | (room[WIDTH-2:0] == {(WIDTH - 1) {1'b0}});

endmodule

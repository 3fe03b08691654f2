// Markab-NTB tracker entry state update

module mkb_tag_state #(
    parameter TAGS = 256
) (
    input  wire [4*TAGS-1:0] state,
    input  wire [  TAGS-1:0] flushed,
    input  wire [      15:0] cm_tag,
    input  wire [       7:0] cm_state,
    input  wire              pick_valid,
    input  wire [       7:0] pick_tag,
    input  wire              walk_valid,
    input  wire [       7:0] walk_tag,
    input  wire              ingress_down,
    input  wire              flush,
    input  wire [       1:0] dep_valid,
    input  wire              dep_live,
    input  wire [      15:0] dep_tag,
    input  wire              npdrop_valid,
    input  wire [       7:0] npdrop_tag,
    input  wire              free_valid,
    input  wire [       7:0] free_tag,
    input  wire              visit_valid,
    input  wire [       7:0] visit_tag,
    input  wire              visit_expired,
    input  wire              visit_over,
    input  wire              flushing,
    input  wire [  TAGS-1:0] cm0_hit,
    input  wire [  TAGS-1:0] cm1_hit,
    input  wire [  TAGS-1:0] alloc_hit,
    input  wire [       3:0] alloc_state,
    input  wire              alloc_flushed,
    output reg  [4*TAGS-1:0] state_next,
    output reg  [  TAGS-1:0] flushed_next,
    output reg  [  TAGS-1:0] forced,
    output reg  [  TAGS-1:0] timed,
    output reg  [  TAGS-1:0] freed
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_FAILED = 4'd4;
  localparam [3:0] ST_ORPHAN = 4'd5;
  localparam [3:0] ST_CANCELLED = 4'd6;
  localparam [3:0] ST_FAILED_QUAR = 4'd7;
  localparam [3:0] ST_ANSWERED = 4'd8;
  localparam [3:0] ST_ANSWERED_QUAR = 4'd9;
  localparam [3:0] ST_QUARANTINED = 4'd10;
  localparam [3:0] ST_CANCEL_QUAR = 4'd13;

  localparam PORTS = 7;
  localparam STATES = 16;
  localparam WORD_W = 8;
  localparam W_SET = 4;
  localparam W_CLEAR = 5;
  localparam W_FORCED = 6;
  localparam W_TIMED = 7;

  localparam PICK = 0;
  localparam WALK = 1;
  localparam DEP0 = 2;
  localparam DEP1 = 3;
  localparam NPDROP = 4;
  localparam FREE = 5;
  localparam VISIT = 6;

  integer i;
  integer j;
  genvar g;
  genvar l;
  genvar s;

  // Tags of the second-port operations, the emitter and the sweep
  wire [PORTS-1:0] port_valid = {
    visit_valid, free_valid, npdrop_valid, dep_valid[1], dep_valid[0], walk_valid, pick_valid
  };
  wire [8*PORTS-1:0] port_tag = {
    visit_tag, free_tag, npdrop_tag, dep_tag[15:8], dep_tag[7:0], walk_tag, pick_tag
  };

  // Decode the tags for the entries
  wire [PORTS*TAGS-1:0] port_hit;

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_decode
      mkb_tag_decode #(
          .TAGS(TAGS)
      ) u_decode (
          .valid(port_valid[g]),
          .tag  (port_tag[8*g+:8]),
          .hit  (port_hit[g*TAGS+:TAGS])
      );
    end
  endgenerate

  // Step every entry from its own state. No entry state passes a tag
  // multiplexer here, so the state loop stays one entry deep.
  wire [WORD_W*TAGS-1:0] own_word;

  generate
    for (g = 0; g < TAGS; g = g + 1) begin : g_entry
      mkb_tag_entry u_step (
          .state(state[4*g+:4]),
          .pick_hit(port_hit[PICK*TAGS+g]),
          .abort_hit(port_hit[WALK*TAGS+g]),
          .ingress_down(ingress_down),
          .dep_hit(port_hit[DEP0*TAGS+g] || port_hit[DEP1*TAGS+g]),
          .dep_live(dep_live),
          .npdrop_hit(port_hit[NPDROP*TAGS+g]),
          .free_hit(port_hit[FREE*TAGS+g]),
          .visit_hit(port_hit[VISIT*TAGS+g]),
          .flush(flush),
          .visit_expired(visit_expired),
          .visit_over(visit_over),
          .flushing(flushing),
          .state_next(own_word[WORD_W*g+:4]),
          .flush_set(own_word[WORD_W*g+W_SET]),
          .flush_clear(own_word[WORD_W*g+W_CLEAR]),
          .forced(own_word[WORD_W*g+W_FORCED]),
          .timed(own_word[WORD_W*g+W_TIMED])
      );
    end
  endgenerate

  // Step each completion lane's tag for every state the lane can leave. The
  // lane state arrives late in the cycle, so it only selects among the results.
  wire [2*WORD_W-1:0] lane_word;

  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      wire [7:0] tag = cm_tag[8*l+:8];
      wire [PORTS-1:0] same;
      wire [WORD_W*STATES-1:0] table_word;

      for (g = 0; g < PORTS; g = g + 1) begin : g_same
        assign same[g] = port_valid[g] && port_tag[8*g+:8] == tag;
      end

      for (s = 0; s < STATES; s = s + 1) begin : g_state
        mkb_tag_entry u_step (
            .state(s[3:0]),
            .pick_hit(same[PICK]),
            .abort_hit(same[WALK]),
            .ingress_down(ingress_down),
            .dep_hit(same[DEP0] || same[DEP1]),
            .dep_live(dep_live),
            .npdrop_hit(same[NPDROP]),
            .free_hit(same[FREE]),
            .visit_hit(same[VISIT]),
            .flush(flush),
            .visit_expired(visit_expired),
            .visit_over(visit_over),
            .flushing(flushing),
            .state_next(table_word[WORD_W*s+:4]),
            .flush_set(table_word[WORD_W*s+W_SET]),
            .flush_clear(table_word[WORD_W*s+W_CLEAR]),
            .forced(table_word[WORD_W*s+W_FORCED]),
            .timed(table_word[WORD_W*s+W_TIMED])
        );
      end

      assign lane_word[WORD_W*l+:WORD_W] = table_word[WORD_W*cm_state[4*l+:4]+:WORD_W];
    end
  endgenerate

  // Settle the flushed flag, which a flushed entry's quarantine follows
  function automatic [3:0] unquarantine;
    input [3:0] code;
    begin
      case (code)
        ST_QUARANTINED, ST_ORPHAN: unquarantine = ST_IDLE;
        ST_FAILED_QUAR: unquarantine = ST_FAILED;
        ST_ANSWERED_QUAR: unquarantine = ST_ANSWERED;
        ST_CANCEL_QUAR: unquarantine = ST_CANCELLED;
        default: unquarantine = code;
      endcase
    end
  endfunction

  // Pick each entry's result. Lane 1 wins over lane 0 on one tag, because it
  // saw lane 0's commit. An entry that no operation names and no flush meets
  // only follows an originator link-down and keeps its flushed flag as it is.
  reg [       3:0] st;
  reg              hit;
  reg [WORD_W-1:0] word;

  always @(*) begin
    for (i = 0; i < TAGS; i = i + 1) begin
      hit = cm0_hit[i] || cm1_hit[i] || flush;
      for (j = 0; j < PORTS; j = j + 1) begin
        hit = hit || port_hit[j*TAGS+i];
      end
      if (cm1_hit[i]) begin
        word = lane_word[WORD_W+:WORD_W];
      end else if (cm0_hit[i]) begin
        word = lane_word[0+:WORD_W];
      end else begin
        word = own_word[WORD_W*i+:WORD_W];
      end
      flushed_next[i] = word[W_SET] || (flushed[i] && !word[W_CLEAR]);
      forced[i] = word[W_FORCED];
      timed[i] = word[W_TIMED];
      st = hit && flushed_next[i] ? unquarantine(word[3:0]) : word[3:0];
      if (alloc_hit[i]) begin
        st = alloc_state;
        flushed_next[i] = alloc_flushed;
        forced[i] = 1'b0;
        timed[i] = 1'b0;
      end
      state_next[4*i+:4] = st;
      freed[i] = state[4*i+:4] != ST_IDLE && st == ST_IDLE;
    end
  end

endmodule

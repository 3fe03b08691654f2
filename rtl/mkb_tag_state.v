// Markab-NTB tracker entry state update

module mkb_tag_state #(
    parameter TAGS = 256
) (
    input  wire [4*TAGS-1:0] state,
    input  wire [  TAGS-1:0] flushed,
    input  wire [       1:0] cm_valid,
    input  wire [      15:0] cm_tag,
    input  wire [       7:0] cm_state,
    input  wire              pick_valid,
    input  wire [       7:0] pick_tag,
    input  wire              walk_valid,
    input  wire [       7:0] walk_tag,
    input  wire              ingress_down,
    input  wire [  TAGS-1:0] live,
    input  wire              pass_start,
    input  wire [       1:0] dep_valid,
    input  wire              dep_live,
    input  wire [      15:0] dep_tag,
    input  wire              npdrop_valid,
    input  wire [       7:0] npdrop_tag,
    input  wire              free_valid,
    input  wire [       7:0] free_tag,
    input  wire              visit_valid,
    input  wire [       7:0] visit_tag,
    input  wire              visit_flush,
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
    output reg  [  TAGS-1:0] live_next,
    output reg  [  TAGS-1:0] freed
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_RESERVED = 4'd1;
  localparam [3:0] ST_PENDING = 4'd2;
  localparam [3:0] ST_ORPHAN = 4'd5;
  localparam [3:0] ST_CANCELLED = 4'd6;

  localparam IW = $clog2(TAGS);
  localparam PORTS = 9;

  localparam CM0 = 0;
  localparam CM1 = 1;
  localparam PICK = 2;
  localparam WALK = 3;
  localparam DEP0 = 4;
  localparam DEP1 = 5;
  localparam NPDROP = 6;
  localparam FREE = 7;
  localparam VISIT = 8;

  integer i;
  integer p;

  // Tags of every operation of the cycle
  wire [PORTS-1:0] port_valid = {
    visit_valid,
    free_valid,
    npdrop_valid,
    dep_valid[1],
    dep_valid[0],
    walk_valid,
    pick_valid,
    cm_valid[1],
    cm_valid[0]
  };
  wire [8*PORTS-1:0] port_tag = {
    visit_tag, free_tag, npdrop_tag, dep_tag[15:8], dep_tag[7:0], walk_tag, pick_tag, cm_tag
  };

  // Work out the final state of each operated tag once. A completion lane
  // sets the state it found, so its own step needs no table read. Every operation on
  // one tag in one cycle is applied in the order of mkb_tag_entry, so all
  // ports that share a tag see the same result.
  wire [4*PORTS-1:0] port_state;
  wire [PORTS-1:0] port_flushed;
  wire [PORTS-1:0] port_forced;
  wire [PORTS-1:0] port_timed;
  genvar g;
  genvar q;

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      wire [7:0] tag = port_tag[8*g+:8];
      wire [PORTS-1:0] same;
      wire [IW-1:0] index = tag[IW-1:0];

      for (q = 0; q < PORTS; q = q + 1) begin : g_same
        assign same[q] = port_valid[q] && port_tag[8*q+:8] == tag;
      end

      mkb_tag_entry u_step (
          .state(g > CM1 ? state[4*index+:4] : ST_IDLE),
          .flushed(flushed[index]),
          .cm0_hit(same[CM0]),
          .cm1_hit(same[CM1]),
          .cm_state(cm_state),
          .pick_hit(same[PICK]),
          .abort_hit(same[WALK]),
          .ingress_down(ingress_down),
          .dep_hit(same[DEP0] || same[DEP1]),
          .dep_live(dep_live),
          .live(live[index]),
          .npdrop_hit(same[NPDROP]),
          .free_hit(same[FREE]),
          .visit_hit(same[VISIT]),
          .visit_flush(visit_flush),
          .visit_expired(visit_expired),
          .visit_over(visit_over),
          .flushing(flushing),
          .state_next(port_state[4*g+:4]),
          .flushed_next(port_flushed[g]),
          .forced(port_forced[g]),
          .timed(port_timed[g])
      );
    end
  endgenerate

  // Decode the tags of the other ports
  wire [PORTS*TAGS-1:0] port_hit;

  assign port_hit[CM0*TAGS+:TAGS] = cm0_hit;
  assign port_hit[CM1*TAGS+:TAGS] = cm1_hit;

  generate
    for (g = PICK; g < PORTS; g = g + 1) begin : g_decode
      mkb_tag_decode #(
          .TAGS(TAGS)
      ) u_decode (
          .valid(port_valid[g]),
          .tag  (port_tag[8*g+:8]),
          .hit  (port_hit[g*TAGS+:TAGS])
      );
    end
  endgenerate

  // Hand every entry the result of any port that names it. An entry that no
  // port names only follows an originator link-down.
  reg [3:0] st;
  reg       hit;

  always @(*) begin
    for (i = 0; i < TAGS; i = i + 1) begin
      hit = 1'b0;
      st = 4'd0;
      flushed_next[i] = 1'b0;
      forced[i] = 1'b0;
      timed[i] = 1'b0;
      for (p = 0; p < PORTS; p = p + 1) begin
        if (port_hit[p*TAGS+i]) begin
          hit = 1'b1;
          st = st | port_state[4*p+:4];
          flushed_next[i] = flushed_next[i] | port_flushed[p];
          forced[i] = forced[i] | port_forced[p];
          timed[i] = timed[i] | port_timed[p];
        end
      end
      if (!hit) begin
        st = state[4*i+:4];
        flushed_next[i] = flushed[i];
        if (ingress_down && st == ST_RESERVED) st = ST_CANCELLED;
        else if (ingress_down && st == ST_PENDING) st = ST_ORPHAN;
      end
      if (alloc_hit[i]) begin
        st = alloc_state;
        flushed_next[i] = alloc_flushed;
        forced[i] = 1'b0;
        timed[i] = 1'b0;
      end
      live_next[i] = !alloc_hit[i] && !pass_start && (live[i] ||
          (dep_live && (port_hit[DEP0*TAGS+i] || port_hit[DEP1*TAGS+i])));
      state_next[4*i+:4] = st;
      freed[i] = state[4*i+:4] != ST_IDLE && st == ST_IDLE;
    end
  end

endmodule

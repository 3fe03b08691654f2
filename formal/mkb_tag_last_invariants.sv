  // Tracker last-flag invariants

  localparam INV_TAGS = $bits(gold_cancel_vec);
  localparam INV_IW = $clog2(INV_TAGS);

  // Track the tags allocated since reset
  reg [INV_TAGS-1:0] allocated = {INV_TAGS{1'b0}};

  always @(posedge clk) begin
    if (!unit_rst_n) allocated <= {INV_TAGS{1'b0}};
    else allocated <= allocated | u_gold.alloc_hit;
  end

  // Name the emitter state that reads the flags
  wire [INV_TAGS-1:0] next_valid = u_gold.next_valid_reg;
  wire read_valid = u_gold.\u_emit.read_valid_reg ;
  wire [7:0] read_tag = u_gold.\u_emit.read_tag_reg ;
  wire follow_valid = u_gold.\u_emit.follow_valid_reg ;
  wire [7:0] follow_tag = u_gold.\u_emit.follow_tag_reg ;
  wire walk_valid = u_gold.\u_emit.walk_valid_reg ;
  wire [7:0] walk_tag = u_gold.\u_emit.walk_tag_reg ;
  wire [7:0] link_word = u_gold.\u_emit.link_rdata ;
  wire [7:0] walk_word = u_gold.\u_emit.walk_rdata ;
  wire [2:0] abort_count = u_gold.\u_emit.abort_count_reg ;
  wire [1:0] abort_head = u_gold.\u_emit.abort_head_reg ;
  wire [2:0] ready_count = u_gold.ready_count_reg;
  wire [1:0] ready_head = u_gold.ready_head_reg;

  function automatic owned(input [7:0] tag, input [INV_TAGS-1:0] flags);
    owned = tag < INV_TAGS && flags[tag[INV_IW-1:0]];
  endfunction

  integer k;

  always @(*) begin
    // The copies differ only in the flags of tags not allocated since reset
    assert (((u_gold.last_reg ^ u_gate.last_reg) & allocated) == {INV_TAGS{1'b0}});

    // Every entry out of idle was allocated
    for (k = 0; k < INV_TAGS; k = k + 1) begin
      assert (u_gold.state_reg[4*k+:4] == 4'd0 || allocated[k]);
    end

    // Every tag that the emitter reads, follows or walks was allocated
    assert (!read_valid || owned(read_tag, allocated));
    assert (!follow_valid || owned(follow_tag, allocated));
    assert (!walk_valid || owned(walk_tag, allocated));
    assert (!read_valid || !next_valid[read_tag[INV_IW-1:0]] || owned(link_word, allocated));
    assert (!walk_valid || !next_valid[walk_tag[INV_IW-1:0]] || owned(walk_word, allocated));

    // Every link word behind a successor flag names an allocated tag
    for (k = 0; k < INV_TAGS; k = k + 1) begin
      assert (!next_valid[k] || owned(u_gold.\u_emit.u_link.u_plain.mem [k], allocated));
      assert (!next_valid[k] || owned(u_gold.\u_emit.u_walk_link.u_plain.mem [k], allocated));
    end

    // Keep the queued aborts allocated and the ready tags inside the table
    assert ({1'b0, abort_count} + {3'd0, read_valid} <= 4'd4);
    assert (ready_count <= 3'd4);
    for (k = 0; k < 4; k = k + 1) begin
      if (k < abort_count) assert (owned(u_gold.\u_emit.abort_fifo_reg [abort_head+k[1:0]], allocated));
      if (k < ready_count) assert (u_gold.ready_tag_reg[{ready_head + k[1:0], 3'b000}+:8] < INV_TAGS);
    end
  end

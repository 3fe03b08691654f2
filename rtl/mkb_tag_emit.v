// Markab-NTB tracker emitter feed

`include "mkb_defs.vh"

module mkb_tag_emit #(
    parameter TAGS = `MKB_TAGS
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cpl_mode,
    input  wire                      ingress_down,
    input  wire                      ingress_down_reg,
    input  wire [          TAGS-1:0] ent_ready,
    input  wire [          TAGS-1:0] ent_last,
    input  wire [          TAGS-1:0] ent_next_valid,
    input  wire [          TAGS-1:0] ent_drop,
    input  wire [          TAGS-1:0] ent_timed,
    input  wire [          TAGS-1:0] ent_noted,
    input  wire [        2*TAGS-1:0] ent_src,
    input  wire [          TAGS-1:0] ent_forced,
    input  wire [          TAGS-1:0] ent_late,
    input  wire                      alloc_fire,
    input  wire [    `MKB_TAG_W-1:0] alloc_tag,
    input  wire                      link_fire,
    input  wire [    `MKB_TAG_W-1:0] link_tag,
    input  wire                      notag_fire,
    // The chain and stamp fields are taken in mkb_tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `MKB_TA_W-1:0] alloc_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               1:0] cm_valid,
    input  wire [  2*`MKB_TAG_W-1:0] cm_tag,
    input  wire [               5:0] cm_status,
    input  wire [2*`MKB_FENCE_W-1:0] cm_fence,
    input  wire [               1:0] cm_fdone,
    output wire                      pick_fire,
    output wire [    `MKB_TAG_W-1:0] pick_tag,
    output wire                      read_hand,
    output wire [    `MKB_TAG_W-1:0] read_tag,
    output wire [               1:0] read_hand_value,
    output wire                      advance_fire,
    output wire [    `MKB_TAG_W-1:0] read_next,
    output wire                      carry_noted,
    output wire                      walk_valid,
    output wire [    `MKB_TAG_W-1:0] walk_tag,
    output wire                      walk_hand,
    output wire                      notag_busy,
    output wire                      m_em_valid,
    input  wire                      m_em_ready,
    output wire [     `MKB_EM_W-1:0] m_em_rec,
    output wire                      timeout_evt,
    output reg                       ecc_cor,
    output reg                       ecc_uncor
);

  localparam [1:0] HAND_ADVANCE = 2'd1;
  localparam [1:0] HAND_ABORT = 2'd2;
  localparam [1:0] HAND_ADVANCE_NOTED = 2'd3;

  localparam [1:0] SRC_ALLOC = 2'd0;
  localparam [1:0] SRC_LANE0 = 2'd1;

  localparam IW = $clog2(TAGS);
  localparam EM_DEPTH = 4;
  localparam ABORT_DEPTH = 4;
  localparam SW = 66;
  localparam DW = 20;

  // Emitter records in flight
  reg [`MKB_EM_W-1:0] em_fifo_reg[0:EM_DEPTH-1];
  reg [EM_DEPTH-1:0] em_drop_reg;
  reg [1:0] em_head_reg;
  reg [2:0] em_count_reg;
  reg read_valid_reg;
  reg [7:0] read_tag_reg;
  reg follow_valid_reg;
  reg [7:0] follow_tag_reg;
  reg notag_valid_reg;
  reg [`MKB_EM_W-1:0] notag_rec_reg;

  // Abort walker
  reg [7:0] abort_fifo_reg[0:ABORT_DEPTH-1];
  reg [1:0] abort_head_reg;
  reg [2:0] abort_count_reg;
  reg walk_valid_reg;
  reg [7:0] walk_tag_reg;

  // Pick a ready head, the successor of the last answer first
  wire room = {1'b0, em_count_reg} + {3'd0, read_valid_reg} < EM_DEPTH &&
      {1'b0, abort_count_reg} + {3'd0, read_valid_reg} < ABORT_DEPTH;
  wire follow_ready = follow_valid_reg && ent_ready[follow_tag_reg[IW-1:0]];
  wire follow_pick = room && follow_ready;
  wire search_pick_valid;
  wire [7:0] search_pick_tag;

  // Answer the entries failed by a timeout, flush or drop, and those of
  // reads past their timeout, ahead of data that is merely ready. The class
  // is chosen from the previous cycle to keep the wide OR off the search path.
  wire [TAGS-1:0] urgent = ent_ready & (ent_forced | ent_late | ent_drop);
  reg urgent_class_reg;

  always @(posedge clk) begin
    if (!rst_n) urgent_class_reg <= 1'b0;
    else urgent_class_reg <= |urgent;
  end

  wire [TAGS-1:0] class_ready = urgent_class_reg ? urgent : ent_ready;

  mkb_tag_search #(
      .TAGS  (TAGS),
      .ROUNDS(1)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .candidates(class_ready),
      .enable(room && !follow_ready),
      .pick_valid(search_pick_valid),
      .pick_index(search_pick_tag)
  );

  assign pick_fire = follow_pick || search_pick_valid;
  assign pick_tag  = follow_pick ? follow_tag_reg : search_pick_tag;

  // Read the context copies of the picked entry
  wire [`MKB_SBYTES_W-1:0] alloc_sbytes = alloc_rec[`MKB_TA_SBYTES];
  wire [SW-1:0] static_rdata;
  wire static_cor;
  wire static_uncor;
  wire [DW-1:0] lane_rdata[0:1];
  wire [1:0] lane_cor;
  wire [1:0] lane_uncor;
  wire [7:0] link_rdata;
  wire link_cor;
  wire link_uncor;
  wire [7:0] walk_rdata;
  wire walk_cor;
  wire walk_uncor;
  wire [7:0] walk_raddr;
  genvar w;

  mkb_tag_ram #(
      .DEPTH(TAGS),
      .WIDTH(SW)
  ) u_static (
      .clk(clk),
      .rst_n(rst_n),
      .we(alloc_fire),
      .waddr(alloc_tag[IW-1:0]),
      .wdata({
        alloc_rec[`MKB_TA_RID],
        alloc_rec[`MKB_TA_OTAG],
        alloc_rec[`MKB_TA_TC],
        alloc_rec[`MKB_TA_ATTR],
        alloc_rec[`MKB_TA_FADDR],
        alloc_sbytes[8:0],
        alloc_rec[`MKB_TA_BCREM],
        alloc_rec[`MKB_TA_ZERO]
      }),
      .raddr(pick_tag[IW-1:0]),
      .rdata(static_rdata),
      .rd_cor(static_cor),
      .rd_uncor(static_uncor)
  );

  generate
    for (w = 0; w < 2; w = w + 1) begin : g_lane
      mkb_tag_ram #(
          .DEPTH(TAGS),
          .WIDTH(DW)
      ) u_lane (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (cm_valid[w]),
          .waddr(cm_tag[8*w+:IW]),
          .wdata({cm_status[3*w+:3], cm_fence[16*w+:16], cm_fdone[w]}),
          .raddr(pick_tag[IW-1:0]),
          .rdata(lane_rdata[w]),
          .rd_cor(lane_cor[w]),
          .rd_uncor(lane_uncor[w])
      );
    end
  endgenerate

  mkb_tag_ram #(
      .DEPTH(TAGS),
      .WIDTH(8)
  ) u_link (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (link_fire),
      .waddr(link_tag[IW-1:0]),
      .wdata(alloc_tag),
      .raddr(pick_tag[IW-1:0]),
      .rdata(link_rdata),
      .rd_cor(link_cor),
      .rd_uncor(link_uncor)
  );

  mkb_tag_ram #(
      .DEPTH(TAGS),
      .WIDTH(8)
  ) u_walk_link (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (link_fire),
      .waddr(link_tag[IW-1:0]),
      .wdata(alloc_tag),
      .raddr(walk_raddr[IW-1:0]),
      .rdata(walk_rdata),
      .rd_cor(walk_cor),
      .rd_uncor(walk_uncor)
  );

  // Build the record. An entry left over from a link-down of the originator
  // only frees its slot, and so does one whose requester fields cannot be
  // corrected. A status or fence that cannot be corrected fails the
  // sub-request like a flush.
  wire [IW-1:0] read_index = read_tag_reg[IW-1:0];
  wire [1:0] read_src = ent_src[2*read_index+:2];
  wire [DW-1:0] read_lane = read_src == SRC_LANE0 ? lane_rdata[0] : lane_rdata[1];
  wire read_from_lane = read_src != SRC_ALLOC;
  wire read_lane_cor = read_from_lane && (read_src == SRC_LANE0 ? lane_cor[0] : lane_cor[1]);
  wire read_lane_uncor = read_from_lane && (read_src == SRC_LANE0 ? lane_uncor[0] : lane_uncor[1]);
  wire read_forced = ent_forced[read_index] || read_lane_uncor;
  wire [2:0] read_status = read_forced ? `MKB_CPL_CA :
      read_from_lane ? read_lane[19:17] : `MKB_CPL_SC;
  wire read_failed = read_status != `MKB_CPL_SC;
  wire read_lost = static_uncor && !ent_drop[read_index];
  wire read_drop = ent_drop[read_index] || static_uncor;
  wire [1:0] read_kind = read_drop ? `MKB_EMK_DROP : !read_failed ? `MKB_EMK_DATA :
      cpl_mode ? `MKB_EMK_ONES : `MKB_EMK_FAIL;
  wire read_abort = read_kind == `MKB_EMK_FAIL;
  reg [`MKB_EM_W-1:0] read_rec;
  reg [8:0] read_sbytes;

  always @(*) begin
    read_rec = {`MKB_EM_W{1'b0}};
    read_rec[`MKB_EM_SLOT] = read_tag_reg;
    read_rec[`MKB_EM_KIND] = read_kind;
    read_rec[`MKB_EM_STATUS] = read_abort ? read_status : `MKB_CPL_SC;
    {
      read_rec[`MKB_EM_RID],
      read_rec[`MKB_EM_OTAG],
      read_rec[`MKB_EM_TC],
      read_rec[`MKB_EM_ATTR],
      read_rec[`MKB_EM_FADDR],
      read_sbytes,
      read_rec[`MKB_EM_BCREM],
      read_rec[`MKB_EM_ZERO]
    } = static_rdata;
    read_rec[`MKB_EM_SBYTES] = {4'd0, read_sbytes};
    read_rec[`MKB_EM_FENCE] = read_from_lane ? read_lane[16:1] : {`MKB_FENCE_W{1'b0}};
    read_rec[`MKB_EM_FDONE] = read_forced || !read_from_lane || read_lane[0];
  end

  // Count a read failed by timeout at the answer of its first timed-out
  // sub-request. The mark travels down the chain with the hand-over.
  wire read_timed = ent_timed[read_index] && read_failed;
  wire read_noted = ent_noted[read_index];
  wire timeout_event = read_valid_reg && !read_drop && read_timed && !read_noted;
  assign carry_noted = read_noted || read_timed;

  // Pass the chain on from the answered entry. A successor not allocated yet
  // is handed over at its allocation, which reads the flag left here.
  wire originator_down = ingress_down || ingress_down_reg;
  wire read_last = ent_last[read_index];
  wire read_linked = ent_next_valid[read_index];
  wire read_go = read_valid_reg && !read_last;
  // A successor link that cannot be corrected is not followed, because it
  // could name the tag of another read. No walk is queued while the
  // originator is down, because its entries are being marked then.
  wire abort_push = read_go && read_linked && !link_uncor && (read_abort || read_lost) &&
      !originator_down;
  assign read_next = link_rdata;
  assign advance_fire = read_go && read_linked && !link_uncor && !read_abort && !read_drop;
  assign read_hand = read_go && !read_linked;
  assign read_tag = read_tag_reg;
  assign read_hand_value = (read_abort || read_drop) ? HAND_ABORT :
      carry_noted ? HAND_ADVANCE_NOTED : HAND_ADVANCE;

  // Walk an aborted chain one entry per cycle
  wire walk_last = ent_last[walk_tag_reg[IW-1:0]];
  wire walk_linked = ent_next_valid[walk_tag_reg[IW-1:0]];
  wire walk_more = walk_valid_reg && !walk_last && walk_linked && !walk_uncor;
  wire abort_pop = abort_count_reg != 3'd0 && !walk_more;
  assign walk_hand  = walk_valid_reg && !walk_last && !walk_linked;
  assign walk_valid = walk_valid_reg;
  assign walk_tag   = walk_tag_reg;

  // Read the successor link with the tag the walker loads next
  assign walk_raddr = walk_more ? walk_rdata : abort_fifo_reg[abort_head_reg];

  // Clear the walks while the originator is down. The down event cancels or
  // orphans every entry they would reach, and a cancelled tag can be handed
  // to a read of the next link before a lagging walk gets to it.
  always @(posedge clk) begin
    if (!rst_n || originator_down) begin
      walk_valid_reg  <= 1'b0;
      abort_head_reg  <= 2'd0;
      abort_count_reg <= 3'd0;
    end else begin
      walk_valid_reg  <= walk_more || abort_pop;
      abort_head_reg  <= abort_head_reg + {1'b0, abort_pop};
      abort_count_reg <= abort_count_reg + {2'd0, abort_push} - {2'd0, abort_pop};
    end
    if (walk_more || abort_pop) walk_tag_reg <= walk_raddr;
    if (abort_push) abort_fifo_reg[abort_head_reg+abort_count_reg[1:0]] <= link_rdata;
  end

  // Records toward the emitter. A stalled record stays until it is taken,
  // except that an originator link-down turns it into a drop.
  reg em_hold_reg;
  reg [`MKB_EM_W-1:0] em_out_reg;
  wire show_notag = notag_valid_reg && !em_hold_reg;
  wire em_pop = m_em_valid && m_em_ready && !show_notag;
  wire notag_pop = m_em_valid && m_em_ready && show_notag;

  assign m_em_valid = rst_n && (show_notag || em_count_reg != 3'd0);
  assign m_em_rec   = em_out_reg;
  assign notag_busy = notag_valid_reg;

  reg [`MKB_EM_W-1:0] notag_rec;

  always @(*) begin
    notag_rec = {`MKB_EM_W{1'b0}};
    notag_rec[`MKB_EM_KIND] = cpl_mode ? `MKB_EMK_ONES : `MKB_EMK_FAIL;
    notag_rec[`MKB_EM_STATUS] = cpl_mode ? `MKB_CPL_SC : `MKB_CPL_CA;
    notag_rec[`MKB_EM_RID] = alloc_rec[`MKB_TA_RID];
    notag_rec[`MKB_EM_OTAG] = alloc_rec[`MKB_TA_OTAG];
    notag_rec[`MKB_EM_TC] = alloc_rec[`MKB_TA_TC];
    notag_rec[`MKB_EM_ATTR] = alloc_rec[`MKB_TA_ATTR];
    notag_rec[`MKB_EM_FADDR] = alloc_rec[`MKB_TA_FADDR];
    notag_rec[`MKB_EM_SBYTES] = alloc_sbytes;
    notag_rec[`MKB_EM_BCREM] = alloc_rec[`MKB_TA_BCREM];
    notag_rec[`MKB_EM_ZERO] = alloc_rec[`MKB_TA_ZERO];
    notag_rec[`MKB_EM_NOSLOT] = 1'b1;
    notag_rec[`MKB_EM_FDONE] = 1'b1;
  end

  // Answers without tags are discarded while the originator is down and in
  // the cycle after, since they belong to reads of the old link
  wire notag_keep = notag_fire && !originator_down;
  wire notag_expired = notag_keep && alloc_rec[`MKB_TA_EXPIRED];
  wire [1:0] em_tail = em_head_reg + em_count_reg[1:0];

  // Load the output record with what the port shows in the next cycle. The
  // record read into an empty FIFO, a new answer without tags and the drop
  // marking of a link-down are taken before they reach their registers, so
  // the record stays in step with m_em_valid.
  wire em_hold_next = m_em_valid && !m_em_ready && !show_notag;
  wire notag_valid_next = notag_keep || (!originator_down && notag_valid_reg && !notag_pop);
  wire [1:0] em_head_next = em_head_reg + {1'b0, em_pop};
  wire em_land = read_valid_reg && em_count_reg == {2'd0, em_pop};
  reg [`MKB_EM_W-1:0] em_out_next;

  always @(*) begin
    em_out_next = em_land ? read_rec : em_fifo_reg[em_head_next];
    if (originator_down || (!em_land && em_drop_reg[em_head_next])) begin
      em_out_next[`MKB_EM_KIND] = `MKB_EMK_DROP;
    end
    if (notag_valid_next && !em_hold_next) begin
      em_out_next = notag_keep ? notag_rec : notag_rec_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      em_head_reg <= 2'd0;
      em_count_reg <= 3'd0;
      em_drop_reg <= {EM_DEPTH{1'b0}};
      read_valid_reg <= 1'b0;
      follow_valid_reg <= 1'b0;
      notag_valid_reg <= 1'b0;
      em_hold_reg <= 1'b0;
    end else begin
      em_hold_reg <= em_hold_next;
      em_head_reg <= em_head_reg + {1'b0, em_pop};
      em_count_reg <= em_count_reg + {2'd0, read_valid_reg} - {2'd0, em_pop};
      read_valid_reg <= pick_fire;
      follow_valid_reg <= advance_fire;
      notag_valid_reg <= notag_valid_next;

      // Mark the queued records from the down cycle on, so none is taken
      // live after it. The record written in the cycle after was read before
      // its entry was marked, so it is caught here too.
      if (originator_down) begin
        em_drop_reg <= {EM_DEPTH{1'b1}};
      end else if (read_valid_reg) begin
        em_drop_reg[em_tail] <= 1'b0;
      end
    end
    if (pick_fire) read_tag_reg <= pick_tag;
    if (advance_fire) follow_tag_reg <= read_next;
    if (read_valid_reg) em_fifo_reg[em_tail] <= read_rec;
    if (notag_keep) notag_rec_reg <= notag_rec;
    em_out_reg <= em_out_next;
  end

  // Report context errors of the reads that are used
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_cor   <= 1'b0;
      ecc_uncor <= 1'b0;
    end else begin
      ecc_cor <= (read_valid_reg && !ent_drop[read_index] && (static_cor || read_lane_cor)) ||
          (read_go && read_linked && link_cor) || (walk_valid_reg && !walk_last && walk_linked && walk_cor);
      ecc_uncor <= (read_valid_reg && !ent_drop[read_index] && (static_uncor || read_lane_uncor)) ||
          (read_go && read_linked && link_uncor) || (walk_valid_reg && !walk_last && walk_linked && walk_uncor);
    end
  end

  // Send one timeout event per cycle
  reg [7:0] timeout_pend_reg;
  reg timeout_evt_reg;
  wire timeout_pop = timeout_pend_reg != 8'd0;
  wire [9:0] timeout_next = {2'd0, timeout_pend_reg} - {9'd0, timeout_pop} +
      {9'd0, timeout_event} + {9'd0, notag_expired};

  always @(posedge clk) begin
    if (!rst_n) begin
      timeout_pend_reg <= 8'd0;
      timeout_evt_reg  <= 1'b0;
    end else begin
      timeout_pend_reg <= timeout_next[9:8] != 2'd0 ? 8'd255 : timeout_next[7:0];
      timeout_evt_reg  <= timeout_pop;
    end
  end

  assign timeout_evt = timeout_evt_reg;

endmodule

// Markab-NTB completion emitter

`include "mkb_defs.vh"

module mkb_cplbuf_emit (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              2:0] mps,
    input  wire                     ingress_down,
    input  wire                     s_em_valid,
    output wire                     s_em_ready,
    input  wire [    `MKB_EM_W-1:0] s_em_rec,
    input  wire [              3:0] col_busy,
    output wire [              3:0] rd_valid,
    output wire [   `MKB_TAG_W-1:0] rd_row,
    input  wire [4*`MKB_HALF_W-1:0] col_rd_data,
    input  wire [              3:0] col_rd_cor,
    input  wire [              3:0] col_rd_uncor,
    input  wire [              3:0] col_rd_poison,
    output wire                     m_free_valid,
    output wire [   `MKB_TAG_W-1:0] m_free_slot,
    output wire                     m_cp_valid,
    input  wire                     m_cp_ready,
    output wire [    `MKB_CP_W-1:0] m_cp_rec,
    output wire                     m_pl_valid,
    input  wire                     m_pl_ready,
    output wire [  `MKB_DATA_W-1:0] m_pl_data,
    output wire                     m_pl_last,
    output wire                     ecc_cor,
    output wire                     ecc_uncor,
    output wire                     push_valid,
    output wire [              1:0] push_lines,
    output wire                     push_data,
    output wire [              9:0] push_len
);

  localparam TW = `MKB_TAG_W;
  localparam HW = `MKB_HALF_W;
  localparam EW = `MKB_EM_W;
  localparam CW = `MKB_CP_W;
  localparam DW = `MKB_DATA_W;
  localparam SLOT_W = 4 * HW;

  // A record waits in the queue until its last completion write is in a
  // column queue. The fill path takes seven cycles from the lanes to a column
  // queue and a record reaches the read stage three cycles after it becomes
  // eligible, so four cycles of age keep a read behind every write that the
  // tracker saw before it issued the record, with one cycle to spare.
  localparam RQ_DEPTH = 8;
  localparam AGE_MIN = 4;

  // Four staging entries let one piece start its reads every cycle while the
  // three before it wait for data.
  localparam STAGES = 4;

  // A piece keeps its lines reserved for about eleven cycles, from admission
  // through the output stages (six), edit and order (three) and the two
  // cycles in which tx takes its lines. At link rate tx sends a 256-byte
  // piece every 3.5 cycles, so four pieces in flight keep it busy. Eight
  // lines hold four such pieces, and six or seven lines leave tx idle for
  // 5 to 13 percent of the time on 512-byte reads.
  localparam PL_DEPTH = 8;
  localparam CP_DEPTH = 8;

  // Staging information: {wait, drop, free, ones, lines, d0, slot, record}
  localparam I_REC = 0;
  localparam I_SLOT = CW;
  localparam I_D0 = CW + TW;
  localparam I_LINES = CW + TW + 6;
  localparam I_ONES = CW + TW + 8;
  localparam I_FREE = CW + TW + 9;
  localparam I_DROP = CW + TW + 10;
  localparam I_WAIT = CW + TW + 11;
  localparam INFO_W = CW + TW + 12;

  integer i;
  integer c;

  // Record queue with an age per entry
  reg [RQ_DEPTH*EW-1:0] rq_rec_reg;
  reg [RQ_DEPTH*3-1:0] rq_age_reg;
  reg [RQ_DEPTH-1:0] rq_dead_reg;
  reg [2:0] rq_head_reg;
  reg [2:0] rq_tail_reg;
  reg [3:0] rq_count_reg;
  reg em_ready_reg;
  wire rq_push = s_em_valid && em_ready_reg;
  wire rq_pop;
  wire [3:0] rq_count_next = rq_count_reg + {3'd0, rq_push} - {3'd0, rq_pop};
  wire [EW-1:0] head_rec = rq_rec_reg[EW*rq_head_reg+:EW];
  wire head_ready = rq_count_reg != 4'd0 && rq_age_reg[3*rq_head_reg+:3] >= AGE_MIN;
  wire head_dead = rq_dead_reg[rq_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_head_reg  <= 3'd0;
      rq_tail_reg  <= 3'd0;
      rq_count_reg <= 4'd0;
      em_ready_reg <= 1'b0;
    end else begin
      rq_head_reg  <= rq_head_reg + {2'd0, rq_pop};
      rq_tail_reg  <= rq_tail_reg + {2'd0, rq_push};
      rq_count_reg <= rq_count_next;
      em_ready_reg <= rq_count_next < RQ_DEPTH;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < RQ_DEPTH; i = i + 1) begin
      if (rq_push && rq_tail_reg == i[2:0]) begin
        rq_rec_reg[EW*i+:EW] <= s_em_rec;
        rq_age_reg[3*i+:3]   <= 3'd0;
      end else if (rq_age_reg[3*i+:3] != 3'd7) begin
        rq_age_reg[3*i+:3] <= rq_age_reg[3*i+:3] + 3'd1;
      end
    end
  end

  // Mark every record taken before or during a link down of the ingress side
  always @(posedge clk) begin
    if (!rst_n) begin
      rq_dead_reg <= {RQ_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < RQ_DEPTH; i = i + 1) begin
        if (rq_push && rq_tail_reg == i[2:0]) begin
          rq_dead_reg[i] <= ingress_down;
        end else if (ingress_down) begin
          rq_dead_reg[i] <= 1'b1;
        end
      end
    end
  end

  // Piece cutter
  reg           pg_valid_reg;
  reg           pg_dead_reg;
  reg  [EW-1:0] pg_rec_reg;
  reg  [  12:0] pg_cur_reg;
  reg  [  12:0] pg_rem_reg;
  reg  [  11:0] pg_bc_reg;

  wire [   1:0] pg_kind = pg_rec_reg[`MKB_EM_KIND];
  wire          pg_fail = pg_kind == `MKB_EMK_FAIL;
  wire          pg_ones = pg_kind == `MKB_EMK_ONES;
  wire          pg_drop = pg_kind == `MKB_EMK_DROP || pg_dead_reg;
  wire          pg_zero = pg_rec_reg[`MKB_EM_ZERO];
  wire          pg_noslot = pg_rec_reg[`MKB_EM_NOSLOT];
  wire          pg_single = pg_fail || pg_zero || pg_drop;
  wire          cut_256 = mps != 3'd0;
  wire [   8:0] pg_off = cut_256 ? {1'b0, pg_cur_reg[7:0]} : {2'b00, pg_cur_reg[6:0]};
  wire [   8:0] pg_room = (cut_256 ? 9'd256 : 9'd128) - pg_off;
  wire          pg_fits = pg_rem_reg <= {4'd0, pg_room};
  wire [   8:0] pg_take = pg_fits ? pg_rem_reg[8:0] : pg_room;
  wire          pg_last = pg_single || pg_fits;
  wire [   9:0] pg_span = {8'd0, pg_cur_reg[1:0]} + {1'b0, pg_take} + 10'd3;
  wire [   9:0] pg_len = pg_fail ? 10'd0 : pg_zero ? 10'd1 : {2'b00, pg_span[9:2]};
  wire [   7:0] pg_end = pg_zero ? pg_cur_reg[7:0] : pg_cur_reg[7:0] + pg_take[7:0] - 8'd1;
  wire [   1:0] pg_lines = (pg_fail || pg_drop) ? 2'd0 : pg_len > 10'd32 ? 2'd2 : 2'd1;
  reg  [   3:0] pg_need;

  // Read the granules from the first byte's to the last byte's
  // The last piece of a slot that is not read names all four columns instead. They are not read,
  // but the slot is freed only after each column has been seen with an empty write queue, so
  // every write accepted for the slot has landed before the tag can be handed out again.
  wire          pg_wait = !pg_noslot && pg_last && (pg_kind != `MKB_EMK_DATA || pg_drop);

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      pg_need[i] = pg_wait || (pg_kind == `MKB_EMK_DATA && !pg_drop && !pg_noslot &&
          i[1:0] >= pg_cur_reg[7:6] && {i[1:0], 6'd0} <= pg_end);
    end
  end

  wire unused_piece = ^{pg_rec_reg[`MKB_EM_FADDR], pg_rec_reg[`MKB_EM_SBYTES], pg_span[1:0]};

  reg [CW-1:0] pg_cp;

  always @(*) begin
    pg_cp = {CW{1'b0}};
    pg_cp[`MKB_CP_RID] = pg_rec_reg[`MKB_EM_RID];
    pg_cp[`MKB_CP_OTAG] = pg_rec_reg[`MKB_EM_OTAG];
    pg_cp[`MKB_CP_TC] = pg_rec_reg[`MKB_EM_TC];
    pg_cp[`MKB_CP_ATTR] = pg_rec_reg[`MKB_EM_ATTR];
    pg_cp[`MKB_CP_STATUS] = pg_fail ? pg_rec_reg[`MKB_EM_STATUS] : `MKB_CPL_SC;
    pg_cp[`MKB_CP_BCNT] = pg_fail ? pg_rec_reg[`MKB_EM_BCREM] : pg_zero ? 12'd1 : pg_bc_reg;
    pg_cp[`MKB_CP_LADDR] = pg_cur_reg[6:0];
    pg_cp[`MKB_CP_LEN] = pg_len;
    pg_cp[`MKB_CP_DATA] = !pg_fail;
    pg_cp[`MKB_CP_FENCE] = pg_rec_reg[`MKB_EM_FENCE];
    pg_cp[`MKB_CP_FDONE] = pg_rec_reg[`MKB_EM_FDONE];
  end

  wire [INFO_W-1:0] pg_info = {
    pg_wait,
    pg_drop,
    !pg_noslot && pg_last,
    pg_ones,
    pg_lines,
    pg_cur_reg[7:2],
    pg_rec_reg[`MKB_EM_SLOT],
    pg_cp
  };

  // Read stage
  reg ip_valid_reg;
  reg ip_dead_reg;
  reg ip_admitted_reg;
  reg [INFO_W-1:0] ip_info_reg;
  reg [3:0] ip_need_reg;
  reg [3:0] ip_issued_reg;
  reg [1:0] ip_idx_reg;

  reg [STAGES-1:0] stg_valid_reg;
  reg [1:0] stg_tail_reg;
  reg [1:0] stg_head_reg;
  reg [4:0] pl_count_reg;
  reg [3:0] cp_count_reg;
  reg [4:0] flight_lines_reg;
  reg [3:0] flight_pieces_reg;
  wire pl_pop;
  wire cp_pop;

  wire [TW-1:0] ip_slot = ip_info_reg[I_SLOT+:TW];
  wire [1:0] ip_quarter = ip_info_reg[I_D0+4+:2];
  wire [1:0] ip_lines = ip_info_reg[I_LINES+:2];
  wire ip_drop = ip_info_reg[I_DROP];
  wire ip_wait = ip_info_reg[I_WAIT];
  wire [4:0] pl_claim = {3'd0, ip_lines} + pl_count_reg + flight_lines_reg;
  wire [3:0] cp_claim = cp_count_reg + flight_pieces_reg;
  wire admit_ok = !stg_valid_reg[stg_tail_reg] &&
      (ip_drop || (pl_claim <= PL_DEPTH && cp_claim < CP_DEPTH));
  wire admit = ip_valid_reg && !ip_admitted_reg && admit_ok;
  wire issue_en = ip_valid_reg && (ip_admitted_reg || admit_ok);
  wire [1:0] issue_idx = ip_admitted_reg ? ip_idx_reg : stg_tail_reg;
  wire [3:0] pending = ip_need_reg & ~ip_issued_reg;
  reg [3:0] col_read;
  reg [3:0] col_mark;
  reg [3:0] gran_read;
  reg [7:0] col_pos;
  reg [7:0] col_gran;
  reg [1:0] gran;

  // Read each pending granule whose column has no write this cycle
  always @(*) begin
    gran_read = 4'd0;
    for (c = 0; c < 4; c = c + 1) begin
      gran = c[1:0] - ip_slot[1:0];
      col_gran[2*c+:2] = gran;
      col_pos[2*c+:2] = gran - ip_quarter;
      col_mark[c] = issue_en && pending[gran] && !col_busy[c];
      col_read[c] = col_mark[c] && !ip_wait;
      gran_read[gran] = col_mark[c];
    end
  end

  wire ip_done = issue_en && (pending & ~gran_read) == 4'd0;
  wire ip_free = !ip_valid_reg || ip_done;
  wire pg_step = pg_valid_reg && ip_free;
  wire pg_load = head_ready && (!pg_valid_reg || (pg_step && pg_last));

  assign rq_pop = pg_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      pg_valid_reg <= 1'b0;
    end else if (pg_load) begin
      pg_valid_reg <= 1'b1;
    end else if (pg_step && pg_last) begin
      pg_valid_reg <= 1'b0;
    end
  end

  // A record caught by a link down ends with one dropped piece
  always @(posedge clk) begin
    if (!rst_n) begin
      pg_dead_reg <= 1'b0;
    end else if (pg_load) begin
      pg_dead_reg <= head_dead || ingress_down;
    end else if (ingress_down) begin
      pg_dead_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pg_load) begin
      pg_rec_reg <= head_rec;
      pg_cur_reg <= {1'b0, head_rec[`MKB_EM_FADDR]};
      pg_rem_reg <= head_rec[`MKB_EM_SBYTES];
      pg_bc_reg  <= head_rec[`MKB_EM_BCREM];
    end else if (pg_step) begin
      pg_cur_reg <= pg_cur_reg + {4'd0, pg_take};
      pg_rem_reg <= pg_rem_reg - {4'd0, pg_take};
      pg_bc_reg  <= pg_bc_reg - {3'd0, pg_take};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ip_valid_reg    <= 1'b0;
      ip_admitted_reg <= 1'b0;
    end else if (ip_free) begin
      ip_valid_reg    <= pg_step;
      ip_admitted_reg <= 1'b0;
    end else if (admit) begin
      ip_admitted_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ip_dead_reg <= 1'b0;
    end else if (ip_free) begin
      ip_dead_reg <= pg_dead_reg || ingress_down;
    end else if (ingress_down) begin
      ip_dead_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ip_free) begin
      ip_info_reg   <= pg_info;
      ip_need_reg   <= pg_need;
      ip_issued_reg <= 4'd0;
    end else if (issue_en) begin
      ip_issued_reg <= ip_issued_reg | gran_read;
    end
    if (admit) begin
      ip_idx_reg <= stg_tail_reg;
    end
  end

  // Read responses
  // A column that is only waited on answers like a read, without data or error counts.
  reg [3:0] rr_valid_reg;
  reg [3:0] rr_mark_reg;
  reg [1:0] rr_idx_reg;
  reg [7:0] rr_pos_reg;
  reg [7:0] rr_gran_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_valid_reg <= 4'd0;
      rr_mark_reg  <= 4'd0;
    end else begin
      rr_valid_reg <= col_read;
      rr_mark_reg  <= col_mark;
    end
  end

  always @(posedge clk) begin
    rr_idx_reg  <= issue_idx;
    rr_pos_reg  <= col_pos;
    rr_gran_reg <= col_gran;
  end

  // Staging entries
  reg [STAGES*SLOT_W-1:0] stg_data_reg;
  reg [STAGES*INFO_W-1:0] stg_info_reg;
  reg [     STAGES*4-1:0] stg_need_reg;
  reg [     STAGES*4-1:0] stg_got_reg;
  reg [       STAGES-1:0] stg_bad_reg;
  reg [       STAGES-1:0] stg_dead_reg;

  reg [              3:0] rr_got;
  reg                     rr_bad;
  reg [       SLOT_W-1:0] rr_data;
  reg [              3:0] rr_fill;
  reg [              2:0] cor_inc;
  reg [              2:0] uncor_inc;

  // Place each returned granule at its quarter of the staging entry
  always @(*) begin
    rr_got    = 4'd0;
    rr_bad    = 1'b0;
    rr_data   = {SLOT_W{1'b0}};
    rr_fill   = 4'd0;
    cor_inc   = 3'd0;
    uncor_inc = 3'd0;
    for (c = 0; c < 4; c = c + 1) begin
      if (rr_mark_reg[c]) begin
        rr_got[rr_gran_reg[2*c+:2]] = 1'b1;
      end
      if (rr_valid_reg[c]) begin
        rr_fill[rr_pos_reg[2*c+:2]] = 1'b1;
        rr_bad = rr_bad || col_rd_uncor[c] || col_rd_poison[c];
        cor_inc = cor_inc + {2'd0, col_rd_cor[c]};
        uncor_inc = uncor_inc + {2'd0, col_rd_uncor[c]};
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        if (rr_valid_reg[c] && rr_pos_reg[2*c+:2] == i[1:0]) begin
          rr_data[HW*i+:HW] = rr_data[HW*i+:HW] | col_rd_data[HW*c+:HW];
        end
      end
    end
  end

  wire stg_done = stg_valid_reg[stg_head_reg] &&
      stg_got_reg[4*stg_head_reg+:4] == stg_need_reg[4*stg_head_reg+:4];

  always @(posedge clk) begin
    if (!rst_n) begin
      stg_dead_reg <= {STAGES{1'b0}};
    end else begin
      for (i = 0; i < STAGES; i = i + 1) begin
        if (admit && stg_tail_reg == i[1:0]) begin
          stg_dead_reg[i] <= ip_dead_reg || ingress_down;
        end else if (ingress_down) begin
          stg_dead_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stg_valid_reg <= {STAGES{1'b0}};
      stg_tail_reg  <= 2'd0;
      stg_head_reg  <= 2'd0;
    end else begin
      for (i = 0; i < STAGES; i = i + 1) begin
        if (admit && stg_tail_reg == i[1:0]) begin
          stg_valid_reg[i] <= 1'b1;
        end else if (stg_done && stg_head_reg == i[1:0]) begin
          stg_valid_reg[i] <= 1'b0;
        end
      end
      stg_tail_reg <= stg_tail_reg + {1'b0, admit};
      stg_head_reg <= stg_head_reg + {1'b0, stg_done};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < STAGES; i = i + 1) begin
      if (admit && stg_tail_reg == i[1:0]) begin
        stg_info_reg[INFO_W*i+:INFO_W] <= ip_info_reg;
        stg_need_reg[4*i+:4] <= ip_need_reg;
        stg_got_reg[4*i+:4] <= 4'd0;
        stg_bad_reg[i] <= 1'b0;
      end else if (rr_mark_reg != 4'd0 && rr_idx_reg == i[1:0]) begin
        stg_got_reg[4*i+:4] <= stg_got_reg[4*i+:4] | rr_got;
        stg_bad_reg[i] <= stg_bad_reg[i] || rr_bad;
      end
      for (c = 0; c < 4; c = c + 1) begin
        if (rr_fill[c] && rr_idx_reg == i[1:0]) begin
          stg_data_reg[SLOT_W*i+HW*c+:HW] <= rr_data[HW*c+:HW];
        end
      end
    end
  end

  // Output stage one: take the finished head entry
  reg              r1_valid_reg;
  reg              r1_dead_reg;
  reg [SLOT_W-1:0] r1_data_reg;
  reg [INFO_W-1:0] r1_info_reg;
  reg              r1_bad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= stg_done;
    end
  end

  // Carry the link-down mark through the output stages
  reg r2_dead_reg;
  reg r3_dead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_dead_reg <= 1'b0;
      r2_dead_reg <= 1'b0;
      r3_dead_reg <= 1'b0;
    end else begin
      r1_dead_reg <= stg_dead_reg[stg_head_reg] || ingress_down;
      r2_dead_reg <= r1_dead_reg || ingress_down;
      r3_dead_reg <= r2_dead_reg || ingress_down;
    end
  end

  always @(posedge clk) begin
    if (stg_done) begin
      r1_data_reg <= stg_data_reg[SLOT_W*stg_head_reg+:SLOT_W];
      r1_info_reg <= stg_info_reg[INFO_W*stg_head_reg+:INFO_W];
      r1_bad_reg  <= stg_bad_reg[stg_head_reg];
    end
  end

  // Free the slot once its last piece is out of the RAM
  reg          free_valid_reg;
  reg [TW-1:0] free_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= stg_done && stg_info_reg[INFO_W*stg_head_reg+I_FREE];
    end
  end

  always @(posedge clk) begin
    free_slot_reg <= stg_info_reg[INFO_W*stg_head_reg+I_SLOT+:TW];
  end

  // Output stage two: rotate by four-DW steps
  reg              r2_valid_reg;
  reg [SLOT_W-1:0] r2_data_reg;
  reg [INFO_W-1:0] r2_info_reg;
  reg              r2_bad_reg;
  reg [SLOT_W-1:0] r2_data_next;

  always @(*) begin
    case (r1_info_reg[I_D0+2+:2])
      2'd0: r2_data_next = r1_data_reg;
      2'd1: r2_data_next = {r1_data_reg[127:0], r1_data_reg[SLOT_W-1:128]};
      2'd2: r2_data_next = {r1_data_reg[255:0], r1_data_reg[SLOT_W-1:256]};
      default: r2_data_next = {r1_data_reg[383:0], r1_data_reg[SLOT_W-1:384]};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_data_reg <= r2_data_next;
      r2_info_reg <= r1_info_reg;
      r2_bad_reg  <= r1_bad_reg;
    end
  end

  // Output stage three: rotate by single DWs
  reg              r3_valid_reg;
  reg [SLOT_W-1:0] r3_data_reg;
  reg [INFO_W-1:0] r3_info_reg;
  reg              r3_bad_reg;
  reg [SLOT_W-1:0] r3_data_next;

  always @(*) begin
    case (r2_info_reg[I_D0+:2])
      2'd0: r3_data_next = r2_data_reg;
      2'd1: r3_data_next = {r2_data_reg[31:0], r2_data_reg[SLOT_W-1:32]};
      2'd2: r3_data_next = {r2_data_reg[63:0], r2_data_reg[SLOT_W-1:64]};
      default: r3_data_next = {r2_data_reg[95:0], r2_data_reg[SLOT_W-1:96]};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (r2_valid_reg) begin
      r3_data_reg <= r3_data_next;
      r3_info_reg <= r2_info_reg;
      r3_bad_reg  <= r2_bad_reg;
    end
  end

  // Build the piece
  wire          out_live = r3_valid_reg && !r3_info_reg[I_DROP] && !r3_dead_reg && !ingress_down;
  wire [   1:0] out_lines = r3_info_reg[I_LINES+:2];
  wire [DW-1:0] out_line0 = r3_info_reg[I_ONES] ? {DW{1'b1}} : r3_data_reg[DW-1:0];
  wire [DW-1:0] out_line1 = r3_info_reg[I_ONES] ? {DW{1'b1}} : r3_data_reg[SLOT_W-1:DW];
  reg  [CW-1:0] out_rec;

  always @(*) begin
    out_rec = r3_info_reg[I_REC+:CW];
    out_rec[`MKB_CP_POISON] = r3_bad_reg;
  end

  // Payload line queue
  // Entries are flat vectors with the head at entry 0, so the output needs no wide mux.
  localparam PL_W = DW + 1;

  reg  [PL_DEPTH*PL_W-1:0] pl_entry_reg;
  reg  [              4:0] pl_unsent_reg;
  wire [              4:0] pl_kept;
  wire [              4:0] pl_cut;
  wire                     pl_push0 = out_live && out_lines != 2'd0;
  wire                     pl_push1 = out_live && out_lines == 2'd2;
  wire [              1:0] cp_head_lines;

  assign pl_pop  = m_pl_valid && m_pl_ready;
  assign pl_kept = pl_count_reg - {4'd0, pl_pop};
  assign pl_cut  = pl_unsent_reg > pl_kept ? pl_kept : pl_unsent_reg;

  // Drop the lines of unreleased pieces at link down
  // They sit at the tail of the queue. Lines of a released piece stay, because tx skips them.
  always @(posedge clk) begin
    if (!rst_n) begin
      pl_count_reg <= 5'd0;
    end else if (ingress_down) begin
      pl_count_reg <= pl_kept - pl_cut;
    end else begin
      pl_count_reg <= pl_kept + {4'd0, pl_push0} + {4'd0, pl_push1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ingress_down) begin
      pl_unsent_reg <= 5'd0;
    end else begin
      pl_unsent_reg <= pl_unsent_reg + {4'd0, pl_push0} + {4'd0, pl_push1} -
          (cp_pop ? {3'd0, cp_head_lines} : 5'd0);
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PL_DEPTH; i = i + 1) begin
      if (i < pl_kept) begin
        if (pl_pop && i < PL_DEPTH - 1) begin
          pl_entry_reg[PL_W*i+:PL_W] <= pl_entry_reg[PL_W*(i+1)+:PL_W];
        end
      end else if (i[4:0] == pl_kept && pl_push0) begin
        pl_entry_reg[PL_W*i+:PL_W] <= {!pl_push1, out_line0};
      end else if (i[4:0] == pl_kept + 5'd1 && pl_push1) begin
        pl_entry_reg[PL_W*i+:PL_W] <= {1'b1, out_line1};
      end
    end
  end

  // Piece record queue
  reg  [CP_DEPTH*CW-1:0] cp_entry_reg;
  wire [            3:0] cp_kept;

  assign cp_pop = m_cp_valid && m_cp_ready;
  assign cp_kept = cp_count_reg - {3'd0, cp_pop};
  assign cp_head_lines = !cp_entry_reg[`MKB_CP_DATA] ? 2'd0 :
      cp_entry_reg[`MKB_CP_LEN] > 10'd32 ? 2'd2 : 2'd1;

  always @(posedge clk) begin
    if (!rst_n || ingress_down) begin
      cp_count_reg <= 4'd0;
    end else begin
      cp_count_reg <= cp_kept + {3'd0, out_live};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CP_DEPTH; i = i + 1) begin
      if (i < cp_kept) begin
        if (cp_pop && i < CP_DEPTH - 1) begin
          cp_entry_reg[CW*i+:CW] <= cp_entry_reg[CW*(i+1)+:CW];
        end
      end else if (i[3:0] == cp_kept && out_live) begin
        cp_entry_reg[CW*i+:CW] <= out_rec;
      end
    end
  end

  // Count the queue space held by pieces between admission and the queues
  wire r3_drop = r3_info_reg[I_DROP];

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_lines_reg  <= 5'd0;
      flight_pieces_reg <= 4'd0;
    end else begin
      flight_lines_reg <= flight_lines_reg + (admit ? {3'd0, ip_lines} : 5'd0) -
          (r3_valid_reg ? {3'd0, out_lines} : 5'd0);
      flight_pieces_reg <= flight_pieces_reg + {3'd0, admit && !ip_drop} -
          {3'd0, r3_valid_reg && !r3_drop};
    end
  end

  // Count errors per granule read
  // Up to four granules can report in one cycle, so the counts wait in a
  // counter that gives one event per cycle and saturates at 31.
  reg [4:0] cor_pend_reg;
  reg [4:0] uncor_pend_reg;
  wire [5:0] cor_sum = {1'b0, cor_pend_reg} + {3'd0, cor_inc} - {5'd0, cor_pend_reg != 5'd0};
  wire [5:0] uncor_sum = {1'b0, uncor_pend_reg} + {3'd0, uncor_inc} - {5'd0, uncor_pend_reg != 5'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      cor_pend_reg   <= 5'd0;
      uncor_pend_reg <= 5'd0;
    end else begin
      cor_pend_reg   <= cor_sum[5] ? 5'd31 : cor_sum[4:0];
      uncor_pend_reg <= uncor_sum[5] ? 5'd31 : uncor_sum[4:0];
    end
  end

  assign s_em_ready = em_ready_reg && rst_n;
  assign rd_valid = col_read;
  assign rd_row = ip_slot;
  assign m_free_valid = free_valid_reg && rst_n;
  assign m_free_slot = free_slot_reg;
  assign m_cp_valid = cp_count_reg != 4'd0 && !ingress_down && rst_n;
  assign m_cp_rec = cp_entry_reg[0+:CW];
  assign m_pl_valid = pl_count_reg != 5'd0 && rst_n;
  assign m_pl_data = pl_entry_reg[0+:DW];
  assign m_pl_last = pl_entry_reg[DW];
  assign ecc_cor = cor_pend_reg != 5'd0 && rst_n;
  assign ecc_uncor = uncor_pend_reg != 5'd0 && rst_n;
  assign push_valid = out_live;
  assign push_lines = out_lines;
  assign push_data = out_rec[`MKB_CP_DATA];
  assign push_len = out_rec[`MKB_CP_LEN];

endmodule

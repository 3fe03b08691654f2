// Markab-NTB completion buffer fill path

`include "mkb_defs.vh"

module mkb_cplbuf_fill (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 1:0] s_cd_valid,
    input  wire [ 2*`MKB_LASTDW_W-1:0] s_cd_first,
    input  wire [ 2*`MKB_LASTDW_W-1:0] s_cd_last,
    input  wire [     `MKB_DATA_W-1:0] s_cd_data,
    input  wire [                 1:0] s_ce_valid,
    input  wire [                 1:0] s_cv_valid,
    input  wire [                 1:0] s_cv_accept,
    input  wire [    2*`MKB_TAG_W-1:0] s_cv_slot,
    input  wire [2*`MKB_SLOT_DW_W-1:0] s_cv_offset,
    input  wire [                 1:0] s_cv_poison,
    output wire [                 3:0] m_wr_valid,
    output wire [    4*`MKB_TAG_W-1:0] m_wr_slot,
    output wire [                 7:0] m_wr_granule,
    output wire [   4*`MKB_HALF_W-1:0] m_wr_data,
    output wire [                 3:0] m_wr_poison
);

  localparam VLAT = `MKB_TAG_VLAT;
  localparam LW = `MKB_LASTDW_W;
  localparam TW = `MKB_TAG_W;
  localparam PW = `MKB_SLOT_DW_W;
  localparam HW = `MKB_HALF_W;
  localparam CTL_W = 4;
  localparam PAY_W = 4 * LW + `MKB_DATA_W;

  // Delay the lanes to meet their verdicts
  reg [VLAT*CTL_W-1:0] dly_ctl_reg;
  reg [VLAT*PAY_W-1:0] dly_pay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dly_ctl_reg <= {(VLAT * CTL_W) {1'b0}};
    end else begin
      dly_ctl_reg <= {dly_ctl_reg[(VLAT-1)*CTL_W-1:0], s_ce_valid, s_cd_valid};
    end
  end

  always @(posedge clk) begin
    dly_pay_reg <= {dly_pay_reg[(VLAT-1)*PAY_W-1:0], s_cd_first, s_cd_last, s_cd_data};
  end

  wire    [            1:0] v_cd_valid = dly_ctl_reg[(VLAT-1)*CTL_W+:2];
  wire    [            1:0] v_ce_valid = dly_ctl_reg[(VLAT-1)*CTL_W+2+:2];
  wire    [`MKB_DATA_W-1:0] v_data = dly_pay_reg[(VLAT-1)*PAY_W+:`MKB_DATA_W];
  wire    [       2*LW-1:0] v_last = dly_pay_reg[(VLAT-1)*PAY_W+`MKB_DATA_W+:2*LW];
  wire    [       2*LW-1:0] v_first = dly_pay_reg[(VLAT-1)*PAY_W+`MKB_DATA_W+2*LW+:2*LW];

  // Context of the completion in progress
  reg                       ctx_accept_reg;
  reg     [         TW-1:0] ctx_slot_reg;
  reg                       ctx_poison_reg;
  reg     [         PW-1:0] ctx_ptr_reg;

  reg     [            1:0] h_accept;
  reg     [       2*TW-1:0] h_slot;
  reg     [            1:0] h_poison;
  reg     [       2*PW-1:0] h_ptr;
  reg     [           15:0] h_count;
  reg     [            1:0] h_has;
  reg     [            7:0] h_shift;
  reg                       run_accept;
  reg     [         TW-1:0] run_slot;
  reg                       run_poison;
  reg     [         PW-1:0] run_ptr;
  integer                   h;

  // Follow the context through both halves
  always @(*) begin
    run_accept = ctx_accept_reg;
    run_slot   = ctx_slot_reg;
    run_poison = ctx_poison_reg;
    run_ptr    = ctx_ptr_reg;
    for (h = 0; h < 2; h = h + 1) begin
      if (s_cv_valid[h]) begin
        run_accept = s_cv_accept[h];
        run_slot   = s_cv_slot[TW*h+:TW];
        run_poison = s_cv_poison[h];
        run_ptr    = s_cv_offset[PW*h+:PW];
      end
      h_accept[h] = run_accept;
      h_slot[TW*h+:TW] = run_slot;
      h_poison[h] = run_poison;
      h_ptr[PW*h+:PW] = run_ptr;
      h_has[h] = v_cd_valid[h] && run_accept;
      h_count[8*h+:8] = h_has[h] ? {4'd0, v_last[LW*h+:LW]} - {4'd0, v_first[LW*h+:LW]} + 8'd1 : 8'd0;
      h_shift[4*h+:4] = run_ptr[3:0] - v_first[LW*h+:LW];
      run_ptr = run_ptr + h_count[8*h+:PW];
      if (v_ce_valid[h]) begin
        run_accept = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_accept_reg <= 1'b0;
    end else begin
      ctx_accept_reg <= run_accept;
    end
  end

  always @(posedge clk) begin
    ctx_slot_reg   <= run_slot;
    ctx_poison_reg <= run_poison;
    ctx_ptr_reg    <= run_ptr;
  end

  // Rotate by four-DW steps
  reg [            1:0] a_has_reg;
  reg [            1:0] a_start_reg;
  reg [            1:0] a_end_reg;
  reg [            1:0] a_poison_reg;
  reg [       2*TW-1:0] a_slot_reg;
  reg [       2*PW-1:0] a_ptr_reg;
  reg [           15:0] a_count_reg;
  reg [            3:0] a_shift_reg;
  reg [`MKB_DATA_W-1:0] a_data_reg;
  reg [`MKB_DATA_W-1:0] a_data_next;

  always @(*) begin
    for (h = 0; h < 2; h = h + 1) begin
      case (h_shift[4*h+2+:2])
        2'd0: a_data_next[HW*h+:HW] = v_data[HW*h+:HW];
        2'd1: a_data_next[HW*h+:HW] = {v_data[HW*h+:HW-128], v_data[HW*h+HW-128+:128]};
        2'd2: a_data_next[HW*h+:HW] = {v_data[HW*h+:HW-256], v_data[HW*h+HW-256+:256]};
        default: a_data_next[HW*h+:HW] = {v_data[HW*h+:HW-384], v_data[HW*h+HW-384+:384]};
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_has_reg   <= 2'b00;
      a_start_reg <= 2'b00;
      a_end_reg   <= 2'b00;
    end else begin
      a_has_reg   <= h_has;
      a_start_reg <= s_cv_valid;
      a_end_reg   <= v_ce_valid;
    end
  end

  always @(posedge clk) begin
    a_poison_reg <= h_poison & h_accept;
    a_slot_reg   <= h_slot;
    a_ptr_reg    <= h_ptr;
    a_count_reg  <= h_count;
    a_shift_reg  <= {h_shift[5:4], h_shift[1:0]};
    a_data_reg   <= a_data_next;
  end

  // Rotate by single DWs
  reg [            1:0] b_has_reg;
  reg [            1:0] b_start_reg;
  reg [            1:0] b_end_reg;
  reg [            1:0] b_poison_reg;
  reg [       2*TW-1:0] b_slot_reg;
  reg [       2*PW-1:0] b_ptr_reg;
  reg [           15:0] b_count_reg;
  reg [`MKB_DATA_W-1:0] b_data_reg;
  reg [`MKB_DATA_W-1:0] b_data_next;

  always @(*) begin
    for (h = 0; h < 2; h = h + 1) begin
      case (a_shift_reg[2*h+:2])
        2'd0: b_data_next[HW*h+:HW] = a_data_reg[HW*h+:HW];
        2'd1: b_data_next[HW*h+:HW] = {a_data_reg[HW*h+:HW-32], a_data_reg[HW*h+HW-32+:32]};
        2'd2: b_data_next[HW*h+:HW] = {a_data_reg[HW*h+:HW-64], a_data_reg[HW*h+HW-64+:64]};
        default: b_data_next[HW*h+:HW] = {a_data_reg[HW*h+:HW-96], a_data_reg[HW*h+HW-96+:96]};
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_has_reg   <= 2'b00;
      b_start_reg <= 2'b00;
      b_end_reg   <= 2'b00;
    end else begin
      b_has_reg   <= a_has_reg;
      b_start_reg <= a_start_reg;
      b_end_reg   <= a_end_reg;
    end
  end

  always @(posedge clk) begin
    b_poison_reg <= a_poison_reg;
    b_slot_reg   <= a_slot_reg;
    b_ptr_reg    <= a_ptr_reg;
    b_count_reg  <= a_count_reg;
    b_data_reg   <= b_data_next;
  end

  // Merge into the open granule and close full or ended granules
  reg                open_valid_reg;
  reg     [  HW-1:0] open_data_reg;

  reg                run_open;
  reg     [  HW-1:0] run_data;
  reg     [  HW-1:0] merged;
  reg     [  HW-1:0] spill;
  reg     [     4:0] fill_end;
  reg                crossing;
  reg     [     3:0] wr_valid;
  reg     [     7:0] wr_granule;
  reg     [4*HW-1:0] wr_data;
  integer            j;

  always @(*) begin
    run_open = open_valid_reg;
    run_data = open_data_reg;
    wr_valid = 4'b0000;
    wr_granule = 8'd0;
    wr_data = {(4 * HW) {1'b0}};
    for (h = 0; h < 2; h = h + 1) begin
      // A start drops what an unterminated predecessor left behind
      if (b_start_reg[h]) begin
        run_open = 1'b0;
      end
      fill_end = {1'b0, b_ptr_reg[PW*h+:4]} + b_count_reg[8*h+:5];
      crossing = b_has_reg[h] && fill_end[4];
      for (j = 0; j < 16; j = j + 1) begin
        merged[32*j+:32] = (b_has_reg[h] && j >= b_ptr_reg[PW*h+:4] && j < fill_end) ?
            b_data_reg[HW*h+32*j+:32] : (run_open ? run_data[32*j+:32] : 32'd0);
        spill[32*j+:32] = (j < fill_end[3:0]) ? b_data_reg[HW*h+32*j+:32] : 32'd0;
      end
      wr_valid[2*h] = crossing;
      wr_granule[4*h+:2] = b_ptr_reg[PW*h+4+:2];
      wr_data[2*HW*h+:HW] = merged;
      if (crossing) begin
        run_open = fill_end[3:0] != 4'd0;
        run_data = spill;
      end else begin
        run_open = run_open || b_has_reg[h];
        run_data = merged;
      end
      wr_valid[2*h+1] = b_end_reg[h] && run_open;
      wr_granule[4*h+2+:2] = b_ptr_reg[PW*h+4+:2] + {1'b0, crossing};
      wr_data[2*HW*h+HW+:HW] = run_data;
      if (b_end_reg[h]) begin
        run_open = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid_reg <= 1'b0;
    end else begin
      open_valid_reg <= run_open;
    end
  end

  always @(posedge clk) begin
    open_data_reg <= run_data;
  end

  // Register the granule writes
  reg [     3:0] w_valid_reg;
  reg [4*TW-1:0] w_slot_reg;
  reg [     7:0] w_granule_reg;
  reg [4*HW-1:0] w_data_reg;
  reg [     3:0] w_poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 4'b0000;
    end else begin
      w_valid_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    w_slot_reg    <= {b_slot_reg[TW+:TW], b_slot_reg[TW+:TW], b_slot_reg[0+:TW], b_slot_reg[0+:TW]};
    w_granule_reg <= wr_granule;
    w_data_reg    <= wr_data;
    w_poison_reg  <= {b_poison_reg[1], b_poison_reg[1], b_poison_reg[0], b_poison_reg[0]};
  end

  assign m_wr_valid   = w_valid_reg;
  assign m_wr_slot    = w_slot_reg;
  assign m_wr_granule = w_granule_reg;
  assign m_wr_data    = w_data_reg;
  assign m_wr_poison  = w_poison_reg;

endmodule

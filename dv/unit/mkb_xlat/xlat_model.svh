// Reference model of request translation

// Configuration the model evaluates against
typedef struct {
  logic [31:0] bar0;
  logic [31:0] bar1;
  logic [63:0] bar2;
  logic [63:0] bar4;
  int sz0;
  int sz1;
  int sz2;
  int sz4;
  logic [63:0] xlat2;
  logic [63:0] xlat4;
  logic [2:0] win_ctrl;
  logic mse;
  logic d3hot;
} model_cfg_t;

// Lookup table and allow lists as seen at the table port
typedef struct {
  logic allow_valid[96];
  logic [15:0] allow_rid[96];
  logic lut_written[256];
  logic [63:0] lut_value[256];
} model_tbl_t;

// Everything one request is expected to produce
typedef struct {
  bit posted;
  bit drop;
  bit [1:0] dec;
  bit [3:0] reason;
  bit [63:0] xaddr;
  bit rr;
  int win;
  bit acc;
  bit acc_write;
  bit acc_space;
  bit [11:0] acc_addr;
  bit [7:0] acc_be;
  bit acc_qw;
  bit [63:0] acc_wdata;
  bit [12:0] acc_cfg_id;
  bit lr;
  bit [1:0] kind;
  bit [2:0] status;
  bit rd;
  bit [1:0] rd_len;
  bit [11:0] bc;
  bit [6:0] la;
  bit [15:0] evt;
  bit log;
  bit [3:0] log_code;
  bit spl;
  bit [9:0] spl_value;
  bit [1:0] npd;
} pred_t;

function automatic logic [31:0] swap32(input logic [31:0] v);
  return {v[7:0], v[15:8], v[23:16], v[31:24]};
endfunction

function automatic logic [63:0] low_mask(input int size);
  if (size >= 64) return '1;
  return (64'd1 << size) - 64'd1;
endfunction

function automatic bit in_bar(input logic [63:0] addr, input logic [63:0] base, input int size);
  if (size == 0) return 0;
  return (addr & ~low_mask(size)) == (base & ~low_mask(size));
endfunction

function automatic bit is_posted_cls(input logic [3:0] cls);
  return cls == `MKB_CLS_MWR || cls == `MKB_CLS_MSG || cls == `MKB_CLS_MSGD ||
      cls == `MKB_CLS_UNSUP_P;
endfunction

function automatic bit model_allowed(input model_tbl_t t, input int win, input logic [15:0] rid);
  for (int e = 0; e < 32; e++) begin
    if (t.allow_valid[win*32+e] && t.allow_rid[win*32+e] == rid) return 1;
  end
  return 0;
endfunction

// Byte count and lower address from the enabled bytes of a read
function automatic void read_span(input logic [63:0] addr, input int len_dw, input logic [3:0] fbe,
                                  input logic [3:0] lbe, output logic [11:0] bc,
                                  output logic [6:0] la);
  int first;
  int last;
  first = -1;
  last  = -1;
  for (int dw = 0; dw < len_dw; dw++) begin
    for (int b = 0; b < 4; b++) begin
      bit on;
      if (dw == 0) on = fbe[b];
      else if (dw == len_dw - 1) on = lbe[b];
      else on = 1;
      if (on) begin
        if (first < 0) first = dw * 4 + b;
        last = dw * 4 + b;
      end
    end
  end
  if (first < 0) begin
    bc = 12'd1;
    la = addr[6:0];
  end else begin
    bc = 12'((last - first + 1) & 12'hFFF);
    la = 7'((int'(addr[6:0]) + first) & 'h7F);
  end
endfunction

// Predict the outcome of one request
function automatic pred_t model_predict(input logic [`MKB_REQ_W-1:0] rec, input model_cfg_t c,
                                        input model_tbl_t t);
  pred_t p;
  logic [127:0] h;
  logic [3:0] hp;
  logic [3:0] cls;
  logic [2:0] fmt;
  logic [4:0] typ;
  int len;
  logic [3:0] fbe;
  logic [3:0] lbe;
  logic [63:0] addr;
  logic [63:0] data;
  bit parity_bad;
  bit good_end;
  bit ep;
  bit mem_on;
  int target;
  logic [7:0] code;
  p = '{default: 0};
  h = rec[`MKB_REQ_HDR];
  hp = rec[`MKB_REQ_HPAR];
  cls = rec[`MKB_REQ_CLS];
  data = rec[`MKB_REQ_DATA];
  fmt = h[31:29];
  typ = h[28:24];
  len = (h[9:0] == 0) ? 1024 : int'(h[9:0]);
  fbe = h[35:32];
  lbe = h[39:36];
  ep = h[14];
  code = h[39:32];
  good_end = rec[`MKB_REQ_END_KNOWN] && rec[`MKB_REQ_END_OK];
  addr = fmt[0] ? {h[95:64], h[127:98], 2'b00} : {32'd0, h[95:66], 2'b00};
  p.posted = is_posted_cls(cls);
  p.npd = !fmt[1] ? 2'd0 : (len > 8) ? 2'd3 : 2'((len + 3) / 4);

  // Completion fields of a non-posted request
  if ((typ == `MKB_TYPE_MEM || typ == `MKB_TYPE_MEMLK) && !fmt[1]) begin
    read_span(addr, len, fbe, lbe, p.bc, p.la);
  end else begin
    p.bc = 12'd4;
    p.la = 7'd0;
  end
  p.status = `MKB_CPL_UR;
  p.dec = `MKB_DEC_DISCARD;
  p.reason = `MKB_EVT_UR;

  parity_bad = 0;
  for (int i = 0; i < 4; i++) begin
    if ((^h[32*i+:32]) != hp[i]) parity_bad = 1;
  end

  // Find the BAR
  mem_on = c.mse && !c.d3hot && (cls == `MKB_CLS_MWR || cls == `MKB_CLS_MRD);
  target = -1;
  if (mem_on) begin
    if (in_bar(addr, {32'd0, c.bar0}, c.sz0)) target = 0;
    else if (in_bar(addr, {32'd0, c.bar1}, c.sz1)) target = 1;
    else if (in_bar(addr, c.bar2, c.sz2)) target = 2;
    else if (in_bar(addr, c.bar4, c.sz4)) target = 4;
  end

  if (parity_bad) begin
    p.reason = `MKB_EVT_HDR_PARITY;
    p.drop   = !p.posted;
  end else if (cls == `MKB_CLS_MWR || cls == `MKB_CLS_MRD) begin
    bit write;
    bit size_ok;
    write   = (cls == `MKB_CLS_MWR);
    size_ok = (len == 1) || (len == 2 && addr[2] == 0);
    if (target == 0) begin
      if (write && ep) p.reason = `MKB_EVT_RX_POISONED;
      else if (write && (!size_ok || !good_end)) p.reason = `MKB_EVT_BAR0_DROP;
      else if (!size_ok) p.status = `MKB_CPL_CA;
      else begin
        p.acc = 1;
        p.acc_write = write;
        p.acc_space = 0;
        p.acc_addr = addr[13:2];
        p.acc_qw = (len == 2);
        p.acc_be = (len == 2) ? {lbe, fbe} : {4'd0, fbe};
        p.acc_wdata = {swap32(data[63:32]), swap32(data[31:0])};
        p.rd = !write;
        p.rd_len = 2'(len);
        if (write) begin
          p.dec = `MKB_DEC_LOCAL;
          p.reason = 0;
        end
      end
    end else if (target > 0) begin
      int win;
      bit enabled;
      logic [63:0] base;
      int size;
      win = (target == 1) ? 0 : (target == 2) ? 1 : 2;
      p.win = win;
      enabled = c.win_ctrl[win];
      if (target == 1) begin
        int seg;
        int index;
        logic [63:0] entry;
        seg   = c.sz1 - 8;
        index = int'((addr >> seg) & 64'hFF);
        entry = t.lut_written[index] ? t.lut_value[index] : 64'd0;
        if (!entry[0]) enabled = 0;
        base = entry;
        size = seg;
      end else if (target == 2) begin
        base = c.xlat2;
        size = c.sz2;
      end else begin
        base = c.xlat4;
        size = c.sz4;
      end
      if (!enabled) begin
        p.status = `MKB_CPL_UR;
      end else if (!model_allowed(t, win, h[63:48])) begin
        p.status = `MKB_CPL_CA;
        p.reason = `MKB_EVT_CA;
      end else if (write) begin
        // a poisoned write is counted by split once its end is known
        p.dec = `MKB_DEC_FORWARD;
        p.reason = ep ? 4'(`MKB_EVT_RX_POISONED) : 4'd0;
        p.xaddr = (base & ~low_mask(size)) | (addr & low_mask(size));
      end else begin
        // a read goes to the read queue with its translated address, whatever the peer's state
        p.rr = 1;
        p.xaddr = (base & ~low_mask(size)) | (addr & low_mask(size));
      end
    end
  end else if (cls == `MKB_CLS_CFGRD || cls == `MKB_CLS_CFGWR) begin
    bit cfg_ok;
    cfg_ok = (typ == `MKB_TYPE_CFG0) && (h[82:80] == 0);
    if (cls == `MKB_CLS_CFGWR && ep) p.evt[`MKB_EVT_RX_POISONED] = 1;
    if (cfg_ok && !(cls == `MKB_CLS_CFGWR && ep)) begin
      p.acc = 1;
      p.acc_write = (cls == `MKB_CLS_CFGWR);
      p.acc_space = 1;
      p.acc_addr = {2'd0, h[75:66]};
      p.acc_qw = 0;
      p.acc_be = {4'd0, fbe};
      p.acc_wdata = {swap32(data[63:32]), swap32(data[31:0])};
      p.acc_cfg_id = {h[95:88], h[87:83]};
      p.rd = (cls == `MKB_CLS_CFGRD);
      p.rd_len = 1;
    end
  end else if (cls == `MKB_CLS_MSG || cls == `MKB_CLS_MSGD) begin
    if (code == `MKB_MSG_PME_TURN_OFF || code == `MKB_MSG_SET_SLOT_PWR) begin
      if (good_end) begin
        p.dec = `MKB_DEC_LOCAL;
        p.reason = 0;
        if (code == `MKB_MSG_PME_TURN_OFF) begin
          p.lr   = 1;
          p.kind = `MKB_LK_PME_TO_ACK;
        end else begin
          p.spl = 1;
          // byte 0 of the payload is the value, byte 1 bits 1:0 the scale
          p.spl_value = {data[17:16], data[31:24]};
        end
      end else begin
        p.reason = `MKB_EVT_MSG_DROPPED;
      end
    end else if (code == `MKB_MSG_VENDOR1) begin
      p.reason = `MKB_EVT_MSG_DROPPED;
    end
  end

  // Non-posted outcome without a register access
  if (!p.posted && !p.drop && !p.acc && !p.rr) begin
    p.lr = 1;
    p.kind = `MKB_LK_CPL;
    p.evt[(p.status==`MKB_CPL_CA)?`MKB_EVT_CA : `MKB_EVT_UR] = 1;
    p.log = 1;
    p.log_code = (p.status == `MKB_CPL_CA) ? `MKB_EVT_CA : `MKB_EVT_UR;
  end
  if (!p.posted && p.acc) p.lr = 1;
  if (p.drop) begin
    p.evt[`MKB_EVT_HDR_PARITY] = 1;
    p.log = 1;
    p.log_code = `MKB_EVT_HDR_PARITY;
  end
  if (p.posted) begin
    p.status = 0;
  end
  return p;
endfunction

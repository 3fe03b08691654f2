// Reference model of read cutting

// Read queue word: the record of 231 bits, then 8 SECDED check bits per 64-bit word
localparam int QUEUE_ENTRY_W = `MKB_RR_W + `MKB_STAMP_W;
localparam int QUEUE_WORDS = (QUEUE_ENTRY_W + 63) / 64;
localparam int QUEUE_W = QUEUE_ENTRY_W + 8 * QUEUE_WORDS;

// One expected sub-request
typedef struct {
  logic [61:0] addr;
  int len;
  logic [3:0] fbe;
  logic [3:0] lbe;
  logic [11:0] faddr;
  int bytes;
  int bcrem;
  bit first;
  bit last;
} sub_t;

// One read as it entered the queue, with everything it is expected to produce
typedef struct {
  logic [`MKB_RR_W-1:0] rec;
  logic [`MKB_STAMP_W-1:0] stamp;
  int entry;
  bit bad;
  bit uncor;
  logic [QUEUE_W-1:0] flip;
  bit zero;
  int total;
  logic [11:0] faddr;
  int mrrs;
  sub_t subs[$];
} read_t;

// Work out the cut from an explicit map of the enabled bytes
function automatic void model_cut(ref read_t r);
  logic [127:0] hdr;
  logic [63:0] start;
  logic [63:0] stop;
  logic [63:0] base;
  int len;
  int step;
  bit enabled[];
  int first_on;
  int last_on;
  int k;
  hdr = r.rec[`MKB_RR_HDR];
  len = (hdr[`MKB_H_LEN] == 0) ? 1024 : int'(hdr[`MKB_H_LEN]);
  start = {r.rec[`MKB_RR_ADDR], 2'b00};
  stop = start + 64'(4 * len);
  base = {start[63:7], 7'd0};
  step = (r.mrrs == 0) ? 128 : 256;

  // Mark the enabled bytes of the read
  enabled = new[4 * len];
  for (int i = 0; i < 4 * len; i++) begin
    if (len == 1) enabled[i] = hdr[32+i];
    else if (i < 4) enabled[i] = hdr[32+i];
    else if (i >= 4 * len - 4) enabled[i] = hdr[36+i-(4*len-4)];
    else enabled[i] = 1'b1;
  end
  first_on = -1;
  last_on = -1;
  for (int i = 0; i < 4 * len; i++) begin
    if (enabled[i]) begin
      if (first_on < 0) first_on = i;
      last_on = i;
    end
  end
  r.zero = first_on < 0;
  if (r.zero) begin
    first_on = 0;
    last_on  = 0;
  end
  r.total = last_on - first_on + 1;
  r.faddr = 12'(start + 64'(first_on));

  // Cut at base + k * step
  r.subs.delete();
  k = 0;
  while (1) begin
    sub_t s;
    logic [63:0] sub_start;
    logic [63:0] sub_stop;
    int lo;
    int hi;
    int on_lo;
    int on_hi;
    sub_start = base + 64'(k * step);
    sub_stop = base + 64'((k + 1) * step);
    if (sub_start < start) sub_start = start;
    if (sub_stop > stop) sub_stop = stop;
    if (sub_start >= stop) break;
    lo = int'(sub_start - start);
    hi = int'(sub_stop - start);
    s.addr = sub_start[63:2];
    s.len = (hi - lo) / 4;
    s.first = lo == 0;
    s.last = hi == 4 * len;
    for (int b = 0; b < 4; b++) begin
      s.fbe[b] = enabled[lo+b];
      s.lbe[b] = (s.len == 1) ? 1'b0 : enabled[hi-4+b];
    end
    on_lo = -1;
    on_hi = -1;
    for (int i = lo; i < hi; i++) begin
      if (enabled[i]) begin
        if (on_lo < 0) on_lo = i;
        on_hi = i;
      end
    end
    if (r.zero) begin
      on_lo = 0;
      on_hi = 0;
    end
    s.faddr = 12'(start + 64'(on_lo));
    s.bytes = on_hi - on_lo + 1;
    s.bcrem = (last_on - on_lo + 1) % 4096;
    r.subs.push_back(s);
    k++;
  end
endfunction

// Byte enables a requester may legally send for a read
function automatic void legal_bes(input int len, input bit qw_aligned, output logic [3:0] fbe,
                                  output logic [3:0] lbe);
  logic [3:0] tail[4] = '{4'b1000, 4'b1100, 4'b1110, 4'b1111};
  logic [3:0] head[4] = '{4'b0001, 4'b0011, 4'b0111, 4'b1111};
  if (len == 1) begin
    fbe = 4'($urandom_range(15));
    lbe = 4'h0;
  end else if (len == 2 && qw_aligned) begin
    fbe = 4'($urandom_range(15, 1));
    lbe = 4'($urandom_range(15, 1));
  end else begin
    fbe = tail[$urandom_range(3)];
    lbe = head[$urandom_range(3)];
  end
endfunction

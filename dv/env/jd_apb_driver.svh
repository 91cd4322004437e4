// APB4 requester

class jd_apb_driver;
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } op_t;

  // Pins towards the block
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;

  // Results
  int unsigned issued;
  int unsigned completed;
  logic [31:0] last_rdata;
  bit last_err;
  int unsigned wait_cycles;
  longint unsigned done_cycle;

  local op_t pending[$];
  local bit in_access;

  function new();
    reset();
  endfunction

  function void reset();
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    in_access = 0;
    pending.delete();
    completed = issued;
  endfunction

  function int unsigned push(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    op_t op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.strb = write ? strb : 4'h0;
    pending.push_back(op);
    issued++;
    return issued;
  endfunction

  // Advance one cycle; inputs are the values sampled at this edge
  function void tick(logic pready, logic [31:0] prdata, logic pslverr, longint unsigned now);
    if (psel && penable) begin
      if (pready === 1'b1) begin
        last_rdata = prdata;
        last_err = pslverr;
        done_cycle = now;
        completed++;
        psel = 0;
        penable = 0;
        wait_cycles = 0;
      end else begin
        wait_cycles++;
        return;
      end
    end else if (psel) begin
      penable = 1;
      return;
    end
    if (pending.size() != 0) begin
      op_t op = pending.pop_front();
      psel = 1;
      penable = 0;
      pwrite = op.write;
      paddr = op.addr;
      pwdata = op.data;
      pstrb = op.strb;
    end
  endfunction
endclass

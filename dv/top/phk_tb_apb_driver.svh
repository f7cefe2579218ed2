class phk_tb_apb_request;
  bit write;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] wdata;
  logic [3:0] strb;
  logic [31:0] rdata;
  bit slverr;
  bit done;
  bit aborted;
  longint t_start;
  longint t_end;

  // access started in the cycle after this read ends, when bit then_bit of the read is set
  phk_tb_apb_request then_request;
  int unsigned then_bit;

  function new(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata = '0,
               logic [3:0] strb = 4'hF);
    this.write = write;
    this.addr = addr;
    this.wdata = wdata;
    this.strb = strb;
    done = 0;
    aborted = 0;
  endfunction
endclass

class phk_tb_apb_driver;
  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_state_e state;
  phk_tb_apb_request pending[$];
  phk_tb_apb_request current;
  int unsigned wait_cycles;
  int unsigned max_wait;

  // pin values for the next cycle
  bit psel;
  bit penable;
  bit pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;

  function new();
    max_wait = 1000;
    clear();
  endfunction

  function void clear();
    state = APB_IDLE;
    if (current != null) begin
      current.aborted = 1;
      current.done = 1;
    end
    current = null;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
  endfunction

  function void sample(longint now, bit pready, logic [31:0] prdata, bit pslverr);
    if (state != APB_ACCESS) return;
    if (pready) begin
      current.rdata = prdata;
      current.slverr = pslverr;
      current.t_end = now;
      current.done = 1;
      if (current.then_request != null && prdata[current.then_bit]) pending.push_front(current.then_request);
      current = null;
      state = APB_IDLE;
    end else if (++wait_cycles > max_wait) begin
      tb_fail($sformatf("APB access to 0x%04h never completed", paddr));
    end
  endfunction

  function void advance(longint now, bit in_reset);
    if (in_reset) begin
      clear();
      return;
    end
    case (state)
      APB_SETUP: begin
        state = APB_ACCESS;
        penable = 1;
        wait_cycles = 0;
      end
      APB_ACCESS: ;
      default: begin
        if (pending.size() != 0) begin
          current = pending.pop_front();
          current.t_start = now;
          state = APB_SETUP;
          psel = 1;
          penable = 0;
          pwrite = current.write;
          paddr = current.addr;
          pwdata = current.write ? current.wdata : $urandom;
          pstrb = current.write ? current.strb : 4'h0;
        end else begin
          psel = 0;
          penable = 0;
        end
      end
    endcase
  endfunction
endclass

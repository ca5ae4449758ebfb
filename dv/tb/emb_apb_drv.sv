interface emb_apb_drv (
    input logic clk
);
  import emb_dpi_pkg::*;

  logic [15:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  bit          busy;
  bit          debug;
  int          gap;                // idle cycles before every transfer
  int          gap_max;            // plus a random 0 to gap_max idle cycles
  longint      done_cycle;
  longint      cycles;

  always @(posedge clk) cycles <= cycles + 1;

  // REQUEST
  bit          req_valid;
  bit          req_write;
  logic [15:0] req_addr;
  logic [31:0] req_wdata;
  logic [3:0]  req_strb;
  int          wait_left;

  // PIN DRIVER
  // Every pin is written here only, on the falling edge. A transfer posted in the time step in which
  // the previous one ends then starts on the next falling edge, with psel held high.
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_DONE
  } apb_state_e;
  apb_state_e state = APB_IDLE;

  task automatic drive_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endtask

  task automatic setup_or_idle();
    if (req_valid && wait_left == 0) begin
      req_valid = 1'b0;
      psel      = 1'b1;
      penable   = 1'b0;
      pwrite    = req_write;
      paddr     = req_addr;
      pwdata    = req_wdata;
      pstrb     = req_write ? req_strb : 4'h0;
      pprot     = 3'b010;
      state     = APB_SETUP;
    end else begin
      if (req_valid) wait_left--;
      drive_idle();
      state = APB_IDLE;
    end
  endtask

  always @(negedge clk) begin
    case (state)
      APB_SETUP: begin
        penable = 1'b1;
        state   = APB_ACCESS;
      end
      APB_ACCESS: ;
      default: setup_or_idle();
    endcase
  end

  task automatic idle();
    req_valid = 1'b0;
    wait_left = 0;
    drive_idle();
    state = APB_IDLE;
  endtask

  // One transfer. Callers from several processes take turns through busy.
  task automatic xfer(input bit write, input int addr, input int wdata, input int strb,
                      output int rdata, output bit err);
    while (busy) @(posedge clk);
    busy = 1'b1;
    req_write = write;
    req_addr  = addr[15:0];
    req_wdata = wdata;
    req_strb  = strb[3:0];
    wait_left = gap + (gap_max > 0 ? emb_tb_rand(gap_max + 1) : 0);
    req_valid = 1'b1;

    // the access ends on the rising edge that sees pready in the access phase, and the falling edge
    // after it drives the next transfer or idle
    do @(posedge clk); while (!(state == APB_ACCESS && pready === 1'b1));
    rdata = prdata;
    err = pslverr;
    state = APB_DONE;
    done_cycle = cycles;
    if (write) emb_apb_seen(addr, wdata, strb, int'(err));
    if (debug) $display("[%0d] APB %s 0x%04h %s 0x%08h%s", cycles, write ? "write" : "read ", addr[15:0],
                        write ? "=" : "->", write ? wdata : rdata, err ? " PSLVERR" : "");
    busy = 1'b0;
  endtask

  task automatic write(input int addr, input int data, output bit err);
    int unused;
    xfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic read(input int addr, output int data, output bit err);
    xfer(1'b0, addr, 0, 0, data, err);
  endtask

endinterface

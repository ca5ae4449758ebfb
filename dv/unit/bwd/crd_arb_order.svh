// CONTROL READ ARBITER ORDER
// Requesters are numbered 0 (emb_cq), 1 (forward expander), 2 (emb_bxp) and 3 (emb_bwd). A fresh
// decision serves the first eligible requester after the one served last. A waiting backward
// burst is eligible once no forward burst waits or after CRD_YIELD_MAX forward bursts, unless the
// read limit holds it back, and the two backward requesters take turns.
int arb_last;
int arb_yield_count;
bit arb_bxp_last;  // the last backward burst was emb_bxp's
bit arb_bwd_capped;  // the read limit holds backward bursts back, set by the testbench

function automatic void arb_order_reset();
  arb_last = 3;
  arb_yield_count = 0;
  arb_bxp_last = 0;
  arb_bwd_capped = 0;
endfunction

// Requester that a fresh decision serves, or -1 when none is eligible
function automatic int arb_order_want(bit [3:0] waiting);
  bit bwd_ok = (!(waiting[0] || waiting[1]) || (arb_yield_count == CRD_YIELD_MAX)) &&
      !arb_bwd_capped;
  bit [3:0] eligible = waiting;
  eligible[2] = waiting[2] && bwd_ok && !(waiting[3] && arb_bxp_last);
  eligible[3] = waiting[3] && bwd_ok && !(waiting[2] && !arb_bxp_last);
  for (int k = 1; k <= 4; k++) begin
    if (eligible[(arb_last+k)%4]) return (arb_last + k) % 4;
  end
  return -1;
endfunction

function automatic void arb_order_serve(bit [3:0] waiting, bit [3:0] served);
  if (served[2] || served[3]) begin
    arb_yield_count = 0;
    arb_bxp_last = served[2];
  end else if ((waiting[2] || waiting[3]) && arb_yield_count < CRD_YIELD_MAX) begin
    arb_yield_count++;
  end
  for (int k = 0; k < 4; k++) begin
    if (served[k]) arb_last = k;
  end
endfunction

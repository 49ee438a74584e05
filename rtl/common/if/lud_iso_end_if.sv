// prot to dma, registered: every OUT commit and CLEAR_HALT discard, the end of an
// isochronous OUT transfer whose DP with LPF came without its DPP, which falls after the
// packets that the endpoint committed before it, and the OUT service interval boundaries.
// dma returns the endpoints whose end waits for a boundary, and the OUT endpoints with work for
// epsch: a packet in pbuf and no end ahead of it that is not yet due, or an end that is due.
interface lud_iso_end_if;
  import lud_pkg::*;

  logic commit;
  logic [3:0] commit_ep;
  logic [PAGE_WIDTH-1:0] commit_page;
  logic discard;
  logic [3:0] discard_ep;
  logic lost_last;
  logic [3:0] lost_last_ep;
  logic [EP_NUM-1:0] boundary;
  logic [EP_NUM-1:0] waiting;
  logic [EP_NUM-1:0] out_work;

  modport prot(
      output commit,
      output commit_ep,
      output commit_page,
      output discard,
      output discard_ep,
      output lost_last,
      output lost_last_ep,
      output boundary,
      input waiting
  );
  modport dma(
      input commit,
      input commit_ep,
      input commit_page,
      input discard,
      input discard_ep,
      input lost_last,
      input lost_last_ep,
      input boundary,
      output waiting,
      output out_work
  );
endinterface

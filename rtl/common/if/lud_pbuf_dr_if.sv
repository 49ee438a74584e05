// pbuf to dma read port (OUT drain): whole committed packets in queue order,
// a packet's pages freed once its last word is read
interface lud_pbuf_dr_if;
  import lud_pkg::*;

  logic rd_req;
  logic [3:0] rd_ep;
  logic rd_start;
  logic [PAGE_WIDTH-1:0] rd_page;
  logic [PKT_LEN_WIDTH-1:0] rd_length;
  logic rd_setup;
  logic rd_valid;
  logic [WORD_BYTES*8-1:0] rd_data;
  logic rd_last;
  logic rd_ready;

  modport dma(
      output rd_req,
      output rd_ep,
      input rd_start,
      input rd_page,
      input rd_length,
      input rd_setup,
      input rd_valid,
      input rd_data,
      input rd_last,
      output rd_ready
  );
  modport pbuf(
      input rd_req,
      input rd_ep,
      output rd_start,
      output rd_page,
      output rd_length,
      output rd_setup,
      output rd_valid,
      output rd_data,
      output rd_last,
      input rd_ready
  );
endinterface

// PBCH payload scrambling mask, one request and one response per payload.
interface hps_bch_if;
  import hps_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [PbchA-1:0] req_bits;  // interleaved payload, a'_0 at bit 31
  logic [PbchCellW-1:0] req_cell;  // N_ID^cell
  lmax_e req_lmax;
  logic rsp_valid;
  logic rsp_ready;
  logic [PbchA-1:0] rsp_mask;  // s_0 at bit 31

  modport client(
      output req_valid,
      output req_bits,
      output req_cell,
      output req_lmax,
      input req_ready,
      input rsp_valid,
      input rsp_mask,
      output rsp_ready
  );
  modport server(
      input req_valid,
      input req_bits,
      input req_cell,
      input req_lmax,
      output req_ready,
      output rsp_valid,
      output rsp_mask,
      input rsp_ready
  );
  modport monitor(
      input req_valid,
      input req_bits,
      input req_cell,
      input req_lmax,
      input req_ready,
      input rsp_valid,
      input rsp_mask,
      input rsp_ready
  );
endinterface

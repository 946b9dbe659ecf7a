// UCI payload RAM read port and entry release, from hps_dci to the slot sequencer.
interface hps_pay_if;
  import hps_pkg::*;

  logic rd_en;
  logic [UciPayloadIdxW-1:0] rd_entry;
  logic [UciPayloadWordIdxW-1:0] rd_word;  // word w holds payload number bits 64w + 63..64w
  logic [UciPayloadWordW-1:0] rd_data;  // two cycles after rd_en
  logic release_valid;  // one cycle, frees the entry
  logic [UciPayloadIdxW-1:0] release_entry;

  modport reader(
      output rd_en,
      output rd_entry,
      output rd_word,
      input rd_data,
      output release_valid,
      output release_entry
  );
  modport store(
      input rd_en,
      input rd_entry,
      input rd_word,
      output rd_data,
      input release_valid,
      input release_entry
  );
  modport monitor(
      input rd_en,
      input rd_entry,
      input rd_word,
      input rd_data,
      input release_valid,
      input release_entry
  );
endinterface

// Slot timing, bank roles and abort or overrun broadcast from the slot sequencer.
interface hps_slot_if;
  import hps_pkg::*;

  logic slot_start;  // first cycle of a new slot
  logic slot_loaded;  // the slot number was loaded since reset
  logic [SlotW-1:0] slot;  // current slot, valid once slot_loaded
  logic fill_bank;  // bank of the current slot
  kill_t kill;

  modport source(
      output slot_start,
      output slot_loaded,
      output slot,
      output fill_bank,
      output kill
  );
  modport sink(
      input slot_start,
      input slot_loaded,
      input slot,
      input fill_bank,
      input kill
  );
endinterface

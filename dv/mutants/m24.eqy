[gold]
read_slang --top hps_enc_ports rtl/pkg/hps_pkg.sv rtl/if/hps_slot_if.sv rtl/if/hps_cbits_if.sv rtl/if/hps_cw_if.sv rtl/gen/hps_enc.sv dv/mutants/hps_enc_ports.sv
prep -top hps_enc_ports

[gate]
read_slang --top hps_enc_ports rtl/pkg/hps_pkg.sv rtl/if/hps_slot_if.sv rtl/if/hps_cbits_if.sv rtl/if/hps_cw_if.sv build/mutants/m24/rtl/gen/hps_enc.sv dv/mutants/hps_enc_ports.sv
prep -top hps_enc_ports

[strategy sat]
use sat
depth 1

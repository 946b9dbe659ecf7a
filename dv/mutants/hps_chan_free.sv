// Proof stand-ins for the noise source and the amplitude unit in a miter of
// hps_chan. Their outputs are free in every cycle. The miter ties each
// output to its twin in the other copy and asserts that both copies drive
// the same inputs, so the proof covers every noise and amplitude sequence.
module hps_chan_noise #(
    localparam int unsigned GaussW = 16
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              clk,
    input  logic              rst_n,
    input  logic              draw,
    input  logic              advance,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [GaussW-1:0] gauss_i,
    output logic              neg_i,
    output logic [GaussW-1:0] gauss_q,
    output logic              neg_q
);

  (* anyseq *) wire [2*GaussW+1:0] word;

  assign {gauss_i, neg_i, gauss_q, neg_q} = word;

endmodule

module hps_chan_amp
  import hps_pkg::*;
#(
    parameter  int unsigned TagW   = 2,
    localparam int unsigned SigmaW = 16,
    localparam int unsigned ShiftW = 5
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic        [     TagW-1:0] start_tag,
    input  logic signed [     SnrW-1:0] snr,
    input  logic        [     CceW-1:0] cce,
    input  al_code_t                    al,
    input  kind_e                       kind,
    input  logic        [WordAddrW-1:0] llr_word,
    input  logic        [    UciEW-1:0] e,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        done,
    output logic        [     TagW-1:0] done_tag,
    output logic        [   SigmaW-1:0] sigma,
    output logic        [   ShiftW-1:0] shift,
    output logic        [WordAddrW-1:0] word_first,
    output logic        [WordAddrW-1:0] word_last
);

  (* anyseq *) wire [1+TagW+SigmaW+ShiftW+2*WordAddrW-1:0] word;

  assign {done, done_tag, sigma, shift, word_first, word_last} = word;

endmodule

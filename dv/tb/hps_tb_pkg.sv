// Reference model and command parser calls shared by the testbench and its monitors.
package hps_tb_pkg;

  // COMMAND KINDS
  localparam int CmdError = -1;
  localparam int CmdEnd = 0;
  localparam int CmdCfg = 1;
  localparam int CmdCommit = 2;
  localparam int CmdGen = 3;
  localparam int CmdSearch = 4;
  localparam int CmdAbort = 5;
  localparam int CmdSlotLoad = 6;
  localparam int CmdStrobe = 7;
  localparam int CmdRun = 8;
  localparam int CmdLlr = 9;
  localparam int CmdReset = 10;
  localparam int CmdApb = 11;
  localparam int CmdExpect = 12;
  localparam int CmdUgen = 14;
  localparam int CmdUdec = 15;
  localparam int CmdBgen = 16;
  localparam int CmdBdec = 17;

  // COMMAND TEXT
  import "DPI-C" function int hps_cmd_open(input string path, input int seed);
  import "DPI-C" function int hps_cmd_next();
  import "DPI-C" function int hps_cmd_line();
  import "DPI-C" function string hps_cmd_text();
  import "DPI-C" function string hps_cmd_error();
  import "DPI-C" function int hps_cmd_has_key(input string key);
  import "DPI-C" function int hps_cmd_get(input string key, input int fallback);
  import "DPI-C" function int hps_cmd_count(input string key);
  import "DPI-C" function int hps_cmd_item(input string key, input int index);
  import "DPI-C" function int hps_cmd_word(input string key, input int index);
  import "DPI-C" function int hps_cmd_uci_word(input string key, input int index);
  import "DPI-C" function int hps_cmd_snr(input string key, input int fallback);

  // TRANSACTION-LEVEL MODEL
  import "DPI-C" function void hps_top_init(input int seed);
  import "DPI-C" function void hps_top_reset(input longint cycle);
  import "DPI-C" function int hps_top_apb(input longint start, input longint finish,
                                          input int write, input int addr, input int data,
                                          input int strb, input int pslverr, input int prdata);
  import "DPI-C" function void hps_top_strobe(input longint cycle);
  import "DPI-C" function int hps_top_llr_beat(input longint cycle, input int tdata,
                                               input int tuser, input int tlast);
  import "DPI-C" function void hps_top_dispatch(input int is_search, input int seq,
                                                input longint cycle);
  import "DPI-C" function void hps_top_unit_report(input int is_search, input int seq,
                                                   input int status, input longint cycle);
  import "DPI-C" function void hps_top_chan_beat(input int seq, input int index,
                                                 input longint cycle);
  import "DPI-C" function int hps_top_sym_beat(input longint cycle, input int tdata,
                                               input int tuser, input int tlast);
  import "DPI-C" function int hps_top_rpt_beat(input longint cycle, input longint data,
                                               input int last);
  import "DPI-C" function string hps_top_report_text();
  import "DPI-C" function void hps_top_pay_entry(input int seq, input int entry,
                                                 input longint cycle);
  import "DPI-C" function void hps_top_pay_release(input int entry, input longint cycle);
  import "DPI-C" function int hps_top_clear_range(input int first, input int last);
  import "DPI-C" function int hps_top_finish(input longint cycle);
  import "DPI-C" function void hps_top_assert_fail(input string text);
  import "DPI-C" function int hps_top_outstanding();
  import "DPI-C" function int hps_top_gain();
  import "DPI-C" function int hps_top_errors();
  import "DPI-C" function int hps_top_checks();
  import "DPI-C" function string hps_top_message();
  import "DPI-C" function int hps_top_note_count();
  import "DPI-C" function string hps_top_note(input int index);
  import "DPI-C" function int hps_top_eq_stage();
  import "DPI-C" function int hps_top_eq_words(input int slot);
  import "DPI-C" function int hps_top_eq_word(input int slot, input int index);
  import "DPI-C" function void hps_top_eq_clear(input int slot);
  import "DPI-C" function int hps_top_noise_open(input string path);
  import "DPI-C" function void hps_top_noise_close();
  import "DPI-C" function int hps_top_irq_sample(input longint cycle, input int irq);
  import "DPI-C" function int hps_top_flag_reports(input int flag);
  import "DPI-C" function int hps_top_both_finishes();
  import "DPI-C" function int hps_top_hits();
  import "DPI-C" function int hps_top_udec_found();
  import "DPI-C" function int hps_top_cover_points();
  import "DPI-C" function string hps_top_cover_name(input int index);
  import "DPI-C" function longint hps_top_cover_count(input int index);
  import "DPI-C" function int hps_top_both_finish(input longint cycle, input int slot,
                                                  input int code0, input int cce0, input int a0,
                                                  input int c_init0, input int code1,
                                                  input int cce1, input int a1,
                                                  input int c_init1);

  // UNIT MODELS FOR THE MONITORS
  import "DPI-C" function void hps_mon_clear();
  import "DPI-C" function void hps_mon_put(input int index, input int word);
  import "DPI-C" function int hps_mon_get(input int index);
  import "DPI-C" function int hps_mon_cbits(input int a, input int rnti);
  import "DPI-C" function int hps_mon_cons(input int k, input int e);
  import "DPI-C" function int hps_mon_encode(input int n_log2);
  import "DPI-C" function int hps_mon_rate_match(input int n_log2, input int mode,
                                                 input int al_code, input int c_init);
  import "DPI-C" function int hps_mon_quantize(input int x, input int gain);
  import "DPI-C" function int hps_mon_bank_word(input int bank, input int word, input int slot);
  import "DPI-C" function int hps_mon_rate_recover(input int slot, input int al_code,
                                                   input int cce, input int a, input int c_init);
  import "DPI-C" function int hps_mon_decode(input int a, input int n_log2);
  import "DPI-C" function int hps_mon_cfg(input int epoch, input int ue);
  import "DPI-C" function int hps_mon_stop(input int slot, input int al_code, input int k);
  import "DPI-C" function int hps_mon_ucons(input int k, input int e);
  import "DPI-C" function int hps_mon_uci(input int seq, input int epoch, input int block);
  import "DPI-C" function int hps_mon_udec(input int slot, input int llr_start, input int e_r,
                                           input int block, input int c_init);
  import "DPI-C" function int hps_mon_udecode(input int k, input int e, input int crc_len);
  import "DPI-C" function int hps_mon_bdec(input int slot, input int llr_start, input int c_init,
                                           input int nu);
  import "DPI-C" function int hps_mon_bdecode();
  import "DPI-C" function string hps_mon_message();

  // Drains the model's messages into $error, so that every simulator fails the run
  function automatic int drain_messages(string where);
    int count = 0;
    string text;
    forever begin
      text = hps_top_message();
      if (text == "") break;
      $error("%s: %s", where, text);
      count++;
    end
    forever begin
      text = hps_mon_message();
      if (text == "") break;
      $error("%s: %s", where, text);
      count++;
    end
    return count;
  endfunction

endpackage

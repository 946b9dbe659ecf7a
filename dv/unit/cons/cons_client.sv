// Search client for the construction testbench: PDCCH and UCI requests against the model.
module cons_client #(
    parameter int unsigned Client  = 0,
    parameter int unsigned Clients = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
           hps_cons_if.client     port,
    output int                    checked,
    output int                    errors,
    output int                    flushes,
    output int                    resets,
    output logic                  done
);
  import hps_pkg::*;

  import "DPI-C" function int tb_cons_ref(
    input  int k,
    input  int e,
    output int n_log2,
    output int mode
  );
  import "DPI-C" function int tb_cons_info_word(input int word);
  import "DPI-C" function int tb_ucons_ref(
    input  int k,
    input  int e,
    input  int n_pc,
    input  int n_pc_wm,
    output int n_log2,
    output int mode
  );
  import "DPI-C" function int tb_ucons_info_word(input int word);
  import "DPI-C" function int tb_ucons_pc_word(input int word);

  localparam int unsigned InfoWords = UciNMax / 32;
  localparam int unsigned RandomUci = 300;

  typedef enum logic [1:0] {
    Gap,
    Request,
    Response,
    Finished
  } state_e;

  // SWEEP
  int list_k[$];
  int list_e[$];
  kind_e list_kind[$];

  function automatic int pc_count(input int k);
    return k >= 18 && k <= 25 ? 3 : 0;
  endfunction

  function automatic int pc_weighted(input int k, input int e);
    return pc_count(k) == 3 && e - k + 3 > 192 ? 1 : 0;
  endfunction

  function automatic void add(input kind_e kind, input int k, input int e);
    list_kind.push_back(kind);
    list_k.push_back(k);
    list_e.push_back(e);
  endfunction

  // UCI requests waiting to be spread through the small sizes
  int uci_k[$];
  int uci_e[$];

  function automatic void add_uci(input int k, input int e);
    uci_k.push_back(k);
    uci_e.push_back(e);
  endfunction

  // PDCCH sizes shared with the generate client, then small K with small E
  // for N = 32 and 64. UCI requests are spread evenly through the small
  // sizes so that they meet the UCI requests of the generate client.
  initial begin
    int position;
    int pdcch_e[5];
    int boundary_e[6];
    int small_k[$];
    int small_e[$];
    int small_index;
    int uci_index;
    pdcch_e = '{108, 216, 432, 864, 1728};
    boundary_e = '{600, 700, 767, 768, 1000, 1023};
    position = 0;
    foreach (pdcch_e[i]) begin
      for (int k = KMin; k <= KMax; k++) begin
        if (k <= pdcch_e[i]) begin
          if (position % Clients == Client) begin
            add(KindPdcch, k, pdcch_e[i]);
          end
          position++;
        end
      end
    end
    for (int k = 4; k <= 31; k++) begin
      for (int e = k; e <= 80; e++) begin
        if (position % Clients == Client) begin
          small_k.push_back(k);
          small_e.push_back(e);
        end
        position++;
      end
    end

    // UCI sizes as on the generate port, then random pairs
    for (int k = 18; k <= 25; k++) begin
      add_uci(k, k + 189);
      add_uci(k, k + 190);
      add_uci(k, k + 3);
      add_uci(k, 64);
      add_uci(k, 8192);
    end
    foreach (boundary_e[i]) begin
      add_uci(boundary_e[i] * 7 / 16, boundary_e[i]);
      add_uci(boundary_e[i] * 7 / 16 + 1, boundary_e[i]);
    end
    add_uci(1023, 1023);
    add_uci(1023, 1024);
    add_uci(1023, 8192);
    add_uci(864, 4096);
    add_uci(31, 8192);
    add_uci(18, 21);
    for (int index = 0; index < int'(RandomUci); index++) begin
      int k;
      int e;
      k = $urandom_range(99, 0) < 30 ? int'($urandom_range(25, 18)) : int'($urandom_range(1023, 26));
      e = k + pc_count(k) + int'($urandom_range(99, 0) < 50 ? $urandom_range(400, 0) :
                                  $urandom_range(8192, 0));
      if (e > 8192) begin
        e = 8192;
      end
      add_uci(k, e);
    end

    small_index = 0;
    uci_index = 0;
    while (small_index < small_k.size() || uci_index < uci_k.size()) begin
      if (small_index >= small_k.size() ||
          (uci_index < uci_k.size() && uci_index * small_k.size() <= small_index * uci_k.size())) begin
        add(KindUci, uci_k[uci_index], uci_e[uci_index]);
        uci_index++;
      end else begin
        add(KindPdcch, small_k[small_index], small_e[small_index]);
        small_index++;
      end
    end
  end

  // CHECK
  function automatic int check_response(input kind_e kind, input int k, input int e,
                                        input cons_rsp_t rsp);
    int n_log2;
    int mode;
    int status;
    int bad;
    logic [31:0] info_word;
    logic [31:0] pc_word;
    bad = 0;
    if (kind == KindUci) begin
      status = tb_ucons_ref(k, e, pc_count(k), pc_weighted(k, e), n_log2, mode);
    end else begin
      status = tb_cons_ref(k, e, n_log2, mode);
    end
    if (status != 0) begin
      $display("cons client %0d: model has no construction for K=%0d E=%0d", Client, k, e);
      return 1;
    end
    if (int'(rsp.n_log2) != n_log2 || int'(rsp.mode) != mode) begin
      $display("cons client %0d: %s K=%0d E=%0d n %0d mode %0d, expected n %0d mode %0d", Client,
               kind.name(), k, e, rsp.n_log2, rsp.mode, n_log2, mode);
      bad = 1;
    end
    for (int word = 0; word < int'(InfoWords); word++) begin
      if (kind == KindUci) begin
        info_word = 32'(tb_ucons_info_word(word));
        pc_word   = 32'(tb_ucons_pc_word(word));
      end else begin
        info_word = word < int'(PdcchNMax / 32) ? 32'(tb_cons_info_word(word)) : '0;
        pc_word   = '0;
      end
      if (rsp.info[32*word+:32] != info_word || rsp.pc[32*word+:32] != pc_word) begin
        $display(
            "cons client %0d: %s K=%0d E=%0d word %0d info %h pc %h, expected info %h pc %h",
            Client, kind.name(), k, e, word, rsp.info[32*word+:32], rsp.pc[32*word+:32],
            info_word, pc_word);
        bad = 1;
      end
    end
    return bad;
  endfunction

  // DRIVER
  state_e state;
  int index;
  int gap;
  int waited;
  int flush_pending_at;
  int flush_accepted_at;
  logic flush_pending;
  logic flush_accepted;

  logic rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  task automatic offer(input int entry);
    port.req_valid <= 1'b1;
    port.req.kind <= list_kind[entry];
    port.req.k <= UciKW'(list_k[entry]);
    port.req.e <= UciEW'(list_e[entry]);
  endtask

  always @(posedge clk) begin
    port.flush <= 1'b0;
    if (!rst_n) begin
      // A source that is not reset keeps offering its request
      port.rsp_ready <= 1'b0;
      if (rst_n_q && (state == Request || state == Response)) begin
        resets <= resets + 1;
      end
      if (state != Finished && index < list_k.size()) begin
        offer(index);
        flush_pending <= 1'b0;
        flush_accepted <= 1'b0;
        waited <= 0;
        state <= Request;
      end
    end else begin
      unique case (state)
        Gap: begin
          if (gap > 0) begin
            gap <= gap - 1;
          end else if (index >= list_k.size()) begin
            done  <= 1'b1;
            state <= Finished;
          end else begin
            offer(index);
            flush_pending <= $urandom_range(99, 0) < 5;
            flush_pending_at <= $urandom_range(2, 0);
            flush_accepted <= $urandom_range(99, 0) < 8;
            flush_accepted_at <= $urandom_range(150, 0);
            waited <= 0;
            state <= Request;
          end
        end
        Request: begin
          if (port.req_valid && port.req_ready) begin
            port.req_valid <= 1'b0;
            port.rsp_ready <= $urandom_range(3, 0) != 0;
            waited <= 0;
            state <= Response;
          end else if (flush_pending && waited == flush_pending_at) begin
            port.req_valid <= 1'b0;
            port.flush <= 1'b1;
            flushes <= flushes + 1;
            gap <= $urandom_range(3, 0);
            state <= Gap;
          end else begin
            waited <= waited + 1;
          end
        end
        Response: begin
          if (port.rsp_valid && port.rsp_ready) begin
            errors <= errors + check_response(list_kind[index], list_k[index], list_e[index],
                                              port.rsp);
            checked <= checked + 1;
            index <= index + 1;
            port.rsp_ready <= 1'b0;
            gap <= $urandom_range(3, 0);
            state <= Gap;
          end else if (flush_accepted && waited == flush_accepted_at) begin
            port.rsp_ready <= 1'b0;
            port.flush <= 1'b1;
            flushes <= flushes + 1;
            gap <= $urandom_range(3, 0);
            state <= Gap;
          end else begin
            waited <= waited + 1;
            port.rsp_ready <= $urandom_range(3, 0) != 0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  initial begin
    state = Gap;
    index = 0;
    gap = 0;
    checked = 0;
    errors = 0;
    flushes = 0;
    resets = 0;
    done = 1'b0;
    port.req_valid = 1'b0;
    port.req = '0;
    port.rsp_ready = 1'b0;
    port.flush = 1'b0;
  end

  function automatic int planned();
    return list_k.size();
  endfunction

endmodule

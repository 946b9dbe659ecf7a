// Construction client for the unit testbench: requests, backpressure, flushes, checks.
module cons_client #(
    parameter int unsigned Client  = 0,
    parameter int unsigned Clients = 2
) (
    input  logic              clk,
    input  logic              rst_n,
           hps_cons_if.client port,
    output int                checked,
    output int                errors,
    output int                flushes,
    output int                resets,
    output logic              done
);
  import hps_pkg::*;

  import "DPI-C" function int tb_cons_ref(
    input  int k,
    input  int e,
    output int n_log2,
    output int mode
  );
  import "DPI-C" function int tb_cons_info_word(input int word);

  localparam int unsigned InfoWords = NMax / 32;

  typedef enum logic [1:0] {
    Gap,
    Request,
    Response,
    Finished
  } state_e;

  // SWEEP
  // PDCCH sizes first, then small K with small E for N = 32 and 64
  int list_k[$];
  int list_e[$];

  initial begin
    int position;
    int pdcch_e  [5];
    pdcch_e  = '{108, 216, 432, 864, 1728};
    position = 0;
    foreach (pdcch_e[i]) begin
      for (int k = KMin; k <= KMax; k++) begin
        if (k <= pdcch_e[i]) begin
          if (position % Clients == Client) begin
            list_k.push_back(k);
            list_e.push_back(pdcch_e[i]);
          end
          position++;
        end
      end
    end
    for (int k = 4; k <= 31; k++) begin
      for (int e = k; e <= 80; e++) begin
        if (position % Clients == Client) begin
          list_k.push_back(k);
          list_e.push_back(e);
        end
        position++;
      end
    end
  end

  // CHECK
  function automatic int check_response(input int k, input int e, input cons_rsp_t rsp);
    int n_log2;
    int mode;
    int status;
    int bad;
    bad = 0;
    status = tb_cons_ref(k, e, n_log2, mode);
    if (status != 0) begin
      $display("cons client %0d: model has no construction for K=%0d E=%0d", Client, k, e);
      return 1;
    end
    if (int'(rsp.n_log2) != n_log2 || int'(rsp.mode) != mode) begin
      $display("cons client %0d: K=%0d E=%0d n %0d mode %0d, expected n %0d mode %0d", Client, k,
               e, rsp.n_log2, rsp.mode, n_log2, mode);
      bad = 1;
    end
    for (int word = 0; word < int'(InfoWords); word++) begin
      if (rsp.info[32*word+:32] != 32'(tb_cons_info_word(word))) begin
        $display("cons client %0d: K=%0d E=%0d info word %0d is %h, expected %h", Client, k, e,
                 word, rsp.info[32*word+:32], tb_cons_info_word(word));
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

  always @(posedge clk) begin
    port.flush <= 1'b0;
    if (!rst_n) begin
      // A source that is not reset keeps offering its request
      port.rsp_ready <= 1'b0;
      if (rst_n_q && (state == Request || state == Response)) begin
        resets <= resets + 1;
      end
      if (state != Finished && index < list_k.size()) begin
        port.req_valid <= 1'b1;
        port.req.k <= KW'(list_k[index]);
        port.req.e <= EW'(list_e[index]);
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
            port.req_valid <= 1'b1;
            port.req.k <= KW'(list_k[index]);
            port.req.e <= EW'(list_e[index]);
            flush_pending <= $urandom_range(99, 0) < 5;
            flush_pending_at <= $urandom_range(2, 0);
            flush_accepted <= $urandom_range(99, 0) < 8;
            flush_accepted_at <= $urandom_range(80, 0);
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
            errors <= errors + check_response(list_k[index], list_e[index], port.rsp);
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

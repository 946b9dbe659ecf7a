// Construction stand-in: answers from the C model after a random delay and honours flushes.
module srch_stub_cons
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,  // no request is accepted while set
    input int delay_max,
    hps_cons_if.server port,
    output int flushes
);

  import "DPI-C" function int srch_cons_n_log2(
    input int k,
    input int e
  );
  import "DPI-C" function int srch_cons_mode(
    input int k,
    input int e
  );
  import "DPI-C" function int srch_cons_info(
    input int k,
    input int e,
    input int word
  );

  import "DPI-C" function int srch_ucons(
    input int k,
    input int e,
    input int item
  );

  logic busy;
  int countdown;
  cons_req_t request;

  assign port.req_ready = rst_n && !busy && !hold && !port.flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      port.rsp_valid <= 1'b0;
      flushes <= 0;
    end else if (busy && port.flush) begin
      busy <= 1'b0;
      port.rsp_valid <= 1'b0;
      flushes <= flushes + 1;
    end else if (!busy) begin
      if (port.req_valid && port.req_ready) begin
        if (port.req.kind == KindUci) begin
          if (int'(port.req.k) > int'(port.req.e) || port.req.k == '0
              || port.req.e > UciEW'(UciEMax)) begin
            $error("UCI construction request out of range: K %0d E %0d", port.req.k, port.req.e);
          end
        end else if (port.req.k > KW'(port.req.e) || port.req.k < KW'(KMin)
            || port.req.k > KW'(KMax)) begin
          $error("construction request out of range: K %0d E %0d", port.req.k, port.req.e);
        end
        busy <= 1'b1;
        request <= port.req;
        countdown <= 2 + $urandom_range(delay_max);
      end
    end else if (port.rsp_valid) begin
      if (port.rsp_ready) begin
        port.rsp_valid <= 1'b0;
        busy <= 1'b0;
      end
    end else if (countdown > 0) begin
      countdown <= countdown - 1;
    end else begin
      port.rsp_valid <= 1'b1;
      if (request.kind == KindUci) begin
        port.rsp.n_log2 <= NLog2W'(srch_ucons(int'(request.k), int'(request.e), 0));
        port.rsp.mode   <= rm_mode_e'(srch_ucons(int'(request.k), int'(request.e), 1));
        for (int word = 0; word < NMax / 32; word++) begin
          port.rsp.info[32*word+:32] <= srch_ucons(int'(request.k), int'(request.e), 2 + word);
          port.rsp.pc[32*word+:32] <= srch_ucons(
              int'(request.k), int'(request.e), 2 + NMax / 32 + word
          );
        end
      end else begin
        port.rsp.n_log2 <= NLog2W'(srch_cons_n_log2(int'(request.k), int'(request.e)));
        port.rsp.mode   <= rm_mode_e'(srch_cons_mode(int'(request.k), int'(request.e)));
        port.rsp.pc     <= '0;
        for (int word = 0; word < NMax / 32; word++) begin
          port.rsp.info[32*word+:32] <= srch_cons_info(int'(request.k), int'(request.e), word);
        end
      end
    end
  end

endmodule

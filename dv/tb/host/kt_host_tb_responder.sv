// Register bus unit model that answers in order after a delay set by the test.
module kt_host_tb_responder
  import kt_host_tb_pkg::*;
#(
    parameter int unsigned WINDOW = 0
) (
    input logic core_clk,
    input logic core_rst_n,
    input longint cycle,
    kt_reg_if.unit regs
);

  typedef struct {
    longint      due;
    logic        we;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        tag;
  } request_t;

  request_t pending  [$];
  longint   last_due;

  always @(posedge core_clk) begin
    request_t request;
    int unsigned word;

    regs.ack     <= 1'b0;
    regs.err     <= 1'b0;
    regs.rdata   <= '0;
    regs.ack_tag <= 1'b0;

    if (!core_rst_n) begin
      pending.delete();
      last_due = 0;
      window_answers[WINDOW] = 0;
    end else begin
      // ANSWER
      if (pending.size() != 0 && pending[0].due <= cycle) begin
        request = pending.pop_front();
        word = int'(request.addr[15:2]);
        regs.ack     <= 1'b1;
        regs.ack_tag <= request.tag;
        if (word >= WINDOW_WORDS) begin
          regs.err <= 1'b1;
        end else if (request.we) begin
          for (int octet = 0; octet < 4; octet++) begin
            if (request.wstrb[octet]) begin
              window_mem[WINDOW][word][8*octet+:8] = request.wdata[8*octet+:8];
            end
          end
        end else begin
          regs.rdata <= window_mem[WINDOW][word];
        end
        window_answers[WINDOW]++;
      end

      // REQUEST
      // A delay of 0 answers in the cycle after the request, the earliest the bus allows.
      if (regs.req) begin
        request.due = cycle + longint'(window_delay[WINDOW]);
        if (request.due <= last_due) request.due = last_due + 1;
        request.we    = regs.we;
        request.addr  = regs.addr;
        request.wdata = regs.wdata;
        request.wstrb = regs.wstrb;
        request.tag   = regs.tag;
        last_due      = request.due;
        pending.push_back(request);
      end
    end

    window_pending[WINDOW]  = pending.size();
    window_next_due[WINDOW] = (pending.size() != 0) ? pending[0].due : 0;
  end

  always @(posedge core_clk) begin
    regs.events <= core_rst_n ? window_events[WINDOW] : '0;
  end

endmodule

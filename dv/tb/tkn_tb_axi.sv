// AXI4 memory slave model

module tkn_tb_axi #(
    parameter int ADDR_W = 40
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       3:0] m_axi_awid,
    input  logic [ADDR_W-1:0] m_axi_awaddr,
    input  logic [       7:0] m_axi_awlen,
    input  logic              m_axi_awvalid,
    output logic              m_axi_awready,
    input  logic [      63:0] m_axi_wdata,
    input  logic              m_axi_wlast,
    input  logic              m_axi_wvalid,
    output logic              m_axi_wready,
    output logic [       3:0] m_axi_bid,
    output logic [       1:0] m_axi_bresp,
    output logic              m_axi_bvalid,
    input  logic              m_axi_bready,
    input  logic [       3:0] m_axi_arid,
    input  logic [ADDR_W-1:0] m_axi_araddr,
    input  logic [       7:0] m_axi_arlen,
    input  logic              m_axi_arvalid,
    output logic              m_axi_arready,
    output logic [       3:0] m_axi_rid,
    output logic [      63:0] m_axi_rdata,
    output logic [       1:0] m_axi_rresp,
    output logic              m_axi_rlast,
    output logic              m_axi_rvalid,
    input  logic              m_axi_rready
);
  import tkn_tb_pkg::*;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  tb_rand rng;
  tb_burst ar_q[$];
  tb_burst aw_q[$];
  tb_burst b_q[$];
  tb_burst read_burst;
  tb_burst write_response;
  bit [63:0] w_data[$];
  bit w_last[$];
  int write_bursts;
  int read_bursts;
  int error_responses;

  function automatic int busy();
    return ar_q.size() + aw_q.size() + b_q.size() + w_data.size() + (read_burst != null ? 1 : 0) +
        (write_response != null ? 1 : 0);
  endfunction

  // Oldest ready burst, the first of its ID when reordering is allowed
  function automatic tb_burst take_ready(ref tb_burst queue[$], input bit reorder);
    int pick = -1;
    int seen[int];
    int candidates[$];
    if (queue.size() == 0) return null;
    if (!reorder) begin
      if (queue[0].ready_at > cycle) return null;
      pick = 0;
    end else begin
      foreach (queue[i]) begin
        if (!seen.exists(queue[i].id)) begin
          seen[queue[i].id] = 1;
          if (queue[i].ready_at <= cycle) candidates.push_back(i);
        end
      end
      if (candidates.size() == 0) return null;
      pick = candidates[rng.below(candidates.size())];
    end
    begin
      tb_burst chosen = queue[pick];
      queue.delete(pick);
      return chosen;
    end
  endfunction

  // Pair write bursts with their data beats and commit them
  function automatic void commit_writes();
    while (aw_q.size() > 0) begin
      tb_burst burst = aw_q[0];
      int last_at = -1;
      int used;
      for (int i = 0; i < w_data.size() && i < burst.beats; i++) begin
        if (w_last[i]) begin
          last_at = i;
          break;
        end
      end
      if (last_at < 0 && w_data.size() < burst.beats) break;
      if (last_at != burst.beats - 1)
        tb_error($sformatf("AXI write at 0x%0h: WLAST on beat %0d of %0d", burst.addr, last_at, burst.beats));
      used = last_at >= 0 ? last_at + 1 : burst.beats;
      for (int i = 0; i < used; i++) begin
        bit [63:0] addr = burst.addr + 64'(8 * i);
        if (!burst.err) begin
          env.mem.write64(addr, w_data[0]);
          env.sb.on_mem_write(addr, w_data[0]);
        end
        void'(w_data.pop_front());
        void'(w_last.pop_front());
      end
      if (burst.err) env.sb.on_write_error(burst.addr, 8 * burst.beats);
      burst.ready_at = cycle + longint'(rng.range(env.axi.b_latency_min, env.axi.b_latency_max));
      b_q.push_back(burst);
      void'(aw_q.pop_front());
      write_bursts++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      w_data.delete();
      w_last.delete();
      read_burst = null;
      write_response = null;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      m_axi_rdata <= '0;
      m_axi_rid <= '0;
      m_axi_rresp <= RESP_OKAY;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= RESP_OKAY;
      if (env != null) begin
        env.axi_busy = 0;
        env.axi_write_pending = 0;
        env.axi_read_pending = 0;
        env.axi_b_pending = 0;
      end
    end else if (env != null) begin
      if (rng == null) rng = new(env.seed * 7 + 3);

      // Accept read bursts
      if (m_axi_arvalid && m_axi_arready) begin
        automatic tb_burst burst = new;
        burst.id = int'(m_axi_arid);
        burst.addr = 64'(m_axi_araddr);
        burst.beats = int'(m_axi_arlen) + 1;
        burst.ready_at = cycle + longint'(rng.range(env.axi.rd_latency_min, env.axi.rd_latency_max));
        burst.err = env.axi.inject(0, burst.addr, 8 * burst.beats);
        if (burst.err) error_responses++;
        env.sb.on_mem_read(burst.addr, 8 * burst.beats, burst.err);
        ar_q.push_back(burst);
        read_bursts++;
        last_progress = cycle;
      end

      // Count read beats
      if (m_axi_rvalid && m_axi_rready) begin
        read_burst.beat++;
        if (read_burst.beat == read_burst.beats) begin
          env.sb.on_read_end(read_burst.addr, 8 * read_burst.beats);
          read_burst = null;
        end
        last_progress = cycle;
      end

      // Accept write bursts and data
      if (m_axi_awvalid && m_axi_awready) begin
        automatic tb_burst burst = new;
        burst.id = int'(m_axi_awid);
        burst.addr = 64'(m_axi_awaddr);
        burst.beats = int'(m_axi_awlen) + 1;
        burst.err = env.axi.inject(1, burst.addr, 8 * burst.beats);
        if (burst.err) error_responses++;
        aw_q.push_back(burst);
        last_progress = cycle;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_data.push_back(m_axi_wdata);
        w_last.push_back(m_axi_wlast);
        last_progress = cycle;
      end
      commit_writes();

      // Retire write responses
      if (m_axi_bvalid && m_axi_bready) begin
        write_response = null;
        last_progress = cycle;
      end

      // Drive ready signals
      m_axi_arready <= rng.chance(env.axi.ar_ready_pm);
      m_axi_awready <= rng.chance(env.axi.aw_ready_pm);
      m_axi_wready <= rng.chance(env.axi.w_ready_pm);

      // Drive read data
      if (!(m_axi_rvalid && !m_axi_rready)) begin
        if (read_burst == null) read_burst = take_ready(ar_q, env.axi.reorder);
        if (read_burst != null && !rng.chance(env.axi.r_gap_pm)) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= 4'(read_burst.id);
          m_axi_rdata <= env.mem.read64(read_burst.addr + 64'(8 * read_burst.beat));
          m_axi_rresp <= read_burst.err ? RESP_SLVERR : RESP_OKAY;
          m_axi_rlast <= read_burst.beat == read_burst.beats - 1;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end

      env.axi_busy = busy();
      env.axi_write_pending = aw_q.size() + w_data.size();
      env.axi_read_pending = ar_q.size() + (read_burst != null ? 1 : 0);
      env.axi_b_pending = b_q.size() + (write_response != null ? 1 : 0);

      // Drive write responses
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        if (write_response == null) write_response = take_ready(b_q, env.axi.reorder);
        if (write_response != null && !rng.chance(env.axi.b_gap_pm)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= 4'(write_response.id);
          m_axi_bresp <= write_response.err ? RESP_SLVERR : RESP_OKAY;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule

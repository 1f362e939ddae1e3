// =============================================================================
// tb_axi_mem.sv
// AXI4 read memory model with latency and reordering
// =============================================================================

module tb_axi_mem
  import tb_kv_pkg::*;
#(
    parameter int unsigned PORT    = 0,
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned NORMAL  = 56
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,

    input  logic [ 5:0] arid_i,
    input  logic [47:0] araddr_i,
    input  logic [ 7:0] arlen_i,
    input  logic [ 2:0] arsize_i,
    input  logic [ 1:0] arburst_i,
    input  logic        arvalid_i,
    output logic        arready_o,

    output logic [  5:0] rid_o,
    output logic [511:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o,
    output logic         rvalid_o,
    input  logic         rready_i,

    output int unsigned outstanding_o,
    output longint      beats_o
);

  typedef struct {
    logic [5:0]  id;
    logic [47:0] addr;
    int unsigned len;
    int unsigned beat;
    longint      due;
  } burst_t;

  burst_t        bursts       [$];
  int            cur;
  logic          ar_pending_q;
  logic   [ 5:0] ar_id_q;
  logic   [47:0] ar_addr_q;
  logic   [ 7:0] ar_len_q;
  int            r_burst_q;
  int            low_run;
  int            live;

  assign outstanding_o = bursts.size();

  function automatic void fail(input string msg);
    $display("[%0d] port %0d: %s", cycle_i, PORT, msg);
    $fatal(1, "memory model check failed");
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // The model drops its outstanding bursts with the block's reset
      bursts.delete();
      arready_o    <= 1'b0;
      rvalid_o     <= 1'b0;
      rlast_o      <= 1'b0;
      rid_o        <= '0;
      rresp_o      <= '0;
      ar_pending_q <= 1'b0;
      r_burst_q    <= -1;
      cur = -1;
      low_run = 0;
      live = 0;
      beats_o <= 0;
    end else begin
      // Entries held by the block: outstanding bursts plus an AR not yet taken
      if (bursts.size() + (arvalid_i ? 1 : 0) > ((held_limit != 0) ? held_limit : NORMAL)) begin
        fail($sformatf("%0d entries held, limit %0d", bursts.size() + arvalid_i, NORMAL));
      end

      // AR stable until taken
      if (ar_pending_q) begin
        if (!arvalid_i || arid_i != ar_id_q || araddr_i != ar_addr_q || arlen_i != ar_len_q) begin
          fail("AR changed before it was taken");
        end
      end

      // AR handshake
      ar_pending_q <= 1'b0;
      if (arvalid_i && arready_o) begin
        burst_t b;
        if (araddr_i[8] != PORT[0]) fail($sformatf("address %h on wrong port", araddr_i));
        if (arsize_i != 3'd6 || arburst_i != 2'b01) fail("ARSIZE or ARBURST wrong");
        if (araddr_i[5:0] != 0) fail("unaligned AR");
        if (32'(arid_i) >= ENTRIES) fail($sformatf("ARID %0d out of range", arid_i));
        if ((araddr_i & CL_REGION) == 0 && arlen_i != 8'd3) fail("page burst not 4 beats");
        if (arlen_i > 8'd3) fail("burst longer than 4 beats");
        foreach (bursts[i]) begin
          if (bursts[i].id == arid_i) fail($sformatf("ARID %0d reused while outstanding", arid_i));
        end
        b.id = arid_i;
        b.addr = araddr_i;
        b.len = 32'(arlen_i);
        b.beat = 0;
        b.due = cycle_i +
            longint'(lat_min + ((lat_max > lat_min) ? $urandom_range(lat_max - lat_min) : 0));
        bursts.push_back(b);
      end else if (arvalid_i) begin
        ar_pending_q <= 1'b1;
        ar_id_q      <= arid_i;
        ar_addr_q    <= araddr_i;
        ar_len_q     <= arlen_i;
      end
      arready_o <= ($urandom_range(99) < ar_ready_pct);

      // Only port 0 lowers RREADY, for exactly four cycles per first-key replay.
      // The first cycle after reset is still quiet.
      if (live < 2) live++;
      if (!rready_i && live >= 2) begin
        if (PORT != 0) fail("RREADY low on port 1");
        low_run++;
        if (low_run > 4) fail("RREADY low for more than four cycles");
      end else if (low_run != 0) begin
        if (low_run != 4) fail($sformatf("RREADY low for %0d cycles", low_run));
        low_run = 0;
      end

      // R beat taken
      if (rvalid_o && rready_i) begin
        beats_o <= beats_o + 1;
        foreach (bursts[i]) begin
          if (bursts[i].id == rid_o) begin
            bursts[i].beat++;
            if (bursts[i].beat > bursts[i].len) begin
              bursts.delete(i);
              if (cur == i) cur = -1;
              else if (cur > i) cur--;
            end
            break;
          end
        end
      end

      // Next beat: any burst past its latency, interleaved or burst by burst.
      // A beat not taken is held.
      if (!(rvalid_o && !rready_i)) rvalid_o <= 1'b0;
      if (!(rvalid_o && !rready_i) && $urandom_range(99) < r_valid_pct) begin
        int pick;
        int ready[$];
        pick = -1;
        ready.delete();
        foreach (bursts[i]) begin
          if (bursts[i].due <= cycle_i) ready.push_back(i);
        end
        if (cur >= 0 && !interleave && bursts[cur].due <= cycle_i) begin
          pick = cur;
        end else if (ready.size() > 0) begin
          pick = ready[$urandom_range(ready.size()-1)];
        end
        if (pick >= 0) begin
          cur = pick;
          rvalid_o <= 1'b1;
          rid_o    <= bursts[pick].id;
          rdata_o  <= beat_data(bursts[pick].addr + 48'(bursts[pick].beat * 64));
          rresp_o  <= beat_resp(bursts[pick].addr, bursts[pick].len, bursts[pick].beat);
          rlast_o  <= (bursts[pick].beat == bursts[pick].len);
        end
      end
    end
  end

endmodule

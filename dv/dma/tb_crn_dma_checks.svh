// DMA testbench scoreboard checks

// Check returned beats in order per client
always @(negedge clk) begin
  if (rst_n && traffic_on) begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      case (ready_mode[c])
        1: cl_dma_rd_ready[c] = 1'b1;
        2: begin
          cl_dma_rd_ready[c] = line_want();
          line_step(dma_cl_rd_valid[c]);
        end
        default: cl_dma_rd_ready[c] = !(hold_client0 && c == 0) && $urandom_range(4) != 0;
      endcase
      if (dma_cl_rd_valid[c] && cl_dma_rd_ready[c]) begin
        beats_taken[c]++;
        if (rd_expect[c].size() == 0) begin
          $display("ERROR client %0d got a beat nobody asked for", c);
          rd_data_errors++;
        end else begin
          rd_expect_t entry;
          entry = rd_expect[c].pop_front();
          rd_beats_checked++;
          if (dma_cl_rd_data[c].error) rd_error_beats++;
          if (dma_cl_rd_data[c].error !== entry.error || dma_cl_rd_data[c].ecc !== entry.ecc)
          begin
            if (rd_error_mismatch < 5)
              $display(
                  "ERROR client %0d addr %h error %0d ecc %0d expected %0d and %0d",
                  c,
                  entry.addr,
                  dma_cl_rd_data[c].error,
                  dma_cl_rd_data[c].ecc,
                  entry.error,
                  entry.ecc
              );
            rd_error_mismatch++;
          end
          if (dma_cl_rd_data[c].last !== entry.last ||
              (!entry.error && dma_cl_rd_data[c].data !== u_mem.read_word(
                  entry.addr
              ))) begin
            if (rd_data_errors < 5)
              $display(
                  "ERROR client %0d addr %h data %h expected %h, last %0d expected %0d",
                  c,
                  entry.addr,
                  dma_cl_rd_data[c].data[31:0],
                  u_mem.read_word(
                      entry.addr
                  ) & 32'hffffffff,
                  dma_cl_rd_data[c].last,
                  entry.last
              );
            rd_data_errors++;
          end
          if (entry.last) rd_requests_done[c]++;
        end
      end
    end
  end
end

// Check write responses and the memory image behind them
always @(negedge clk) begin
  if (rst_n && traffic_on) begin
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (dma_cl_wr_rsp_valid[c]) begin
        if (wr_expect[c].size() == 0) begin
          $display("ERROR write client %0d got a response nobody asked for", c);
          wr_rsp_mismatch++;
        end else begin
          wr_expect_t entry;
          entry = wr_expect[c].pop_front();
          wr_requests_done++;
          if (dma_cl_wr_rsp_error[c]) wr_error_responses++;
          if (dma_cl_wr_rsp_error[c] !== entry.error) begin
            $display("ERROR write client %0d addr %h error %0d expected %0d", c, entry.addr,
                     dma_cl_wr_rsp_error[c], entry.error);
            wr_rsp_mismatch++;
          end
          if (dma_cl_wr_rsp_ecc[c]) wr_ecc_responses++;
          if (dma_cl_wr_rsp_ecc[c] !== entry.ecc) begin
            $display("ERROR write client %0d addr %h ECC flag %0d expected %0d", c, entry.addr,
                     dma_cl_wr_rsp_ecc[c], entry.ecc);
            wr_ecc_mismatch++;
          end
          if (!entry.error && !entry.ecc) begin
            for (int k = 0; k < entry.beats; k++) begin
              logic [AXI_ADDR_W-1:0] addr;
              addr = entry.addr + AXI_ADDR_W'(k * BEAT_BYTES);
              if (!u_mem.mem.exists(
                      addr
                  ) || !written.exists(
                      addr
                  ) || u_mem.mem[addr] !== written[addr]) begin
                if (wr_data_errors < 5)
                  $display("ERROR write client %0d addr %h not in memory as written", c, addr);
                wr_data_errors++;
              end
            end
          end
        end
      end
    end
  end
end

// Count return buffer ECC events, one per cycle because the log is always ready.
// Both engines log their own buffers as the DMA engine (MEM_DMA), so an event
// with any other source counts as other.
always @(negedge clk) begin
  if (rst_n && rd_log_valid) begin
    if (rd_log_event.kind == FK_RAM_CORRECTED && rd_log_event.source == MEM_DMA) log_corrected++;
    else if (rd_log_event.kind == FK_RAM_UNCORR && rd_log_event.source == MEM_DMA) log_uncorr++;
    else log_other++;
  end
  if (rst_n && wr_log_valid) begin
    if (wr_log_event.kind == FK_RAM_CORRECTED && wr_log_event.source == MEM_DMA)
      wr_log_corrected++;
    else if (wr_log_event.kind == FK_RAM_UNCORR && wr_log_event.source == MEM_DMA)
      wr_log_uncorr++;
    else wr_log_other++;
  end
  if (rst_n && (rd_log_lost != '0 || wr_log_lost)) log_lost++;
end

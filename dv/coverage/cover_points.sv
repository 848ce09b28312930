// Cover points of the test plan, bound into the units of dl_top
`include "dl_defs.vh"

// Completion records, blocks and the manager port
module dl_top_cover #(
    parameter int N_LAYERS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic cmp_valid,
    input logic cmp_ready,
    input logic [`DL_STATUS_W-1:0] cmp_status,
    input logic [`DL_CODE_W-1:0] cmp_code,

    input logic blk_valid,
    input logic blk_ready,
    input logic [`DL_LAYERS_W-1:0] blk_layers,
    input logic [`DL_QM_VEC_W-1:0] blk_qm,
    input logic [`DL_NOISE_W-1:0] blk_noise,
    input logic [`DL_JOB_W-1:0] blk_job,
    input logic chan_singular_valid,
    input logic [`DL_JOB_W-1:0] chan_singular_job,

    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`DL_AXI_ID_W-1:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  localparam int IDS = 1 << `DL_AXI_ID_W;

  covergroup cg_completion with function sample (logic [7:0] status, logic [7:0] code);
    cp_status : coverpoint status {
      bins ok = {`DL_ST_OK};
      bins desc_err = {`DL_ST_DESC_ERR};
      bins read_err = {`DL_ST_READ_ERR};
      bins write_err = {`DL_ST_WRITE_ERR};
      bins window_err = {`DL_ST_WINDOW_ERR};
      bins aborted = {`DL_ST_ABORTED};
      bins deadline_kill = {`DL_ST_DEADLINE_KILL};
    }
    cp_code : coverpoint code {
      bins none = {`DL_ERR_NONE};
      bins descriptor[] = {[`DL_ERR_CELL_MISMATCH : `DL_ERR_WIN_SINR]};
      bins window_burst = {`DL_ERR_WIN_BURST};
      bins read_iq = {`DL_ERR_READ_IQ};
      bins read_h = {`DL_ERR_READ_H};
      bins read_noise = {`DL_ERR_READ_NOISE};
      bins write = {`DL_ERR_WRITE};
      bins abort_read = {`DL_ERR_ABORT_READ};
      bins abort_unread = {`DL_ERR_ABORT_UNREAD};
      bins deadline = {`DL_ERR_DEADLINE};
    }
  endgroup

  covergroup cg_layer_qm with function sample (int layer, logic [1:0] qm);
    cp_layer : coverpoint layer {bins position[] = {[0 : 15]};}
    cp_qm : coverpoint qm {
      bins qpsk = {2'd0};
      bins qam16 = {2'd1};
      bins qam64 = {2'd2};
      bins qam256 = {2'd3};
    }
    x_layer_qm : cross cp_layer, cp_qm;
  endgroup

  covergroup cg_manager_port with function sample (
      logic reads_full, logic writes_full, logic both_full, logic interleaved);
    cp_reads_16 : coverpoint reads_full {bins hit = {1'b1};}
    cp_writes_8 : coverpoint writes_full {bins hit = {1'b1};}
    cp_reads_16_writes_8 : coverpoint both_full {bins hit = {1'b1};}
    cp_read_interleave : coverpoint interleaved {bins hit = {1'b1};}
  endgroup

  covergroup cg_read_response with function sample (logic [1:0] resp);
    cp_rresp : coverpoint resp {
      bins okay = {2'd0};
      bins slverr = {2'd2};
      bins decerr = {2'd3};
    }
  endgroup

  covergroup cg_write_response with function sample (logic [1:0] resp);
    cp_bresp : coverpoint resp {
      bins okay = {2'd0};
      bins slverr = {2'd2};
      bins decerr = {2'd3};
    }
  endgroup

  covergroup cg_top_corner with function sample (
      logic mixed_block, logic singular_zero_noise, logic decerr_mid_burst);
    cp_qpsk_256qam_block : coverpoint mixed_block {bins hit = {1'b1};}
    cp_singular_zero_noise : coverpoint singular_zero_noise {bins hit = {1'b1};}
    cp_decerr_mid_burst : coverpoint decerr_mid_burst {bins hit = {1'b1};}
  endgroup

  cg_completion completion_cover = new;
  cg_top_corner corner_cover = new;
  cg_layer_qm layer_qm_cover = new;
  cg_manager_port port_cover = new;
  cg_read_response read_response_cover = new;
  cg_write_response write_response_cover = new;

  // Outstanding transactions and open read bursts per ID
  int reads_out;
  int writes_out;
  logic [IDS-1:0] open_reg;
  logic [(1<<`DL_JOB_W)-1:0] zero_noise_reg;
  logic has_qpsk;
  logic has_qam256;

  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire interleaved = r_fire && (open_reg & ~(IDS'(1) << m_axi_rid)) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= 0;
      writes_out <= 0;
      open_reg <= '0;
      zero_noise_reg <= '0;
    end else begin
      reads_out <= reads_out + int'(m_axi_arvalid && m_axi_arready) - int'(r_fire && m_axi_rlast);
      writes_out <= writes_out + int'(m_axi_awvalid && m_axi_awready) - int'(b_fire);
      if (r_fire) begin
        open_reg[m_axi_rid] <= !m_axi_rlast;
      end
      if (blk_valid && blk_ready) begin
        zero_noise_reg[blk_job] <= blk_noise == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (cmp_valid && cmp_ready) begin
        completion_cover.sample(cmp_status, cmp_code);
      end
      if (blk_valid && blk_ready) begin
        has_qpsk = 1'b0;
        has_qam256 = 1'b0;
        for (int layer = 0; layer < N_LAYERS; layer++) begin
          if (layer < int'(blk_layers)) begin
            layer_qm_cover.sample(layer, blk_qm[2*layer+:2]);
            has_qpsk |= blk_qm[2*layer+:2] == `DL_QM_QPSK;
            has_qam256 |= blk_qm[2*layer+:2] == `DL_QM_256QAM;
          end
        end
        corner_cover.sample(has_qpsk && has_qam256, 1'b0, 1'b0);
      end
      if (chan_singular_valid && zero_noise_reg[chan_singular_job]) begin
        corner_cover.sample(1'b0, 1'b1, 1'b0);
      end
      if (r_fire && m_axi_rresp == 2'd3 && open_reg[m_axi_rid] && !m_axi_rlast) begin
        corner_cover.sample(1'b0, 1'b0, 1'b1);
      end
      port_cover.sample(reads_out >= 16, writes_out >= 8, reads_out >= 16 && writes_out >= 8, interleaved);
      if (r_fire) begin
        read_response_cover.sample(m_axi_rresp);
      end
      if (b_fire) begin
        write_response_cover.sample(m_axi_bresp);
      end
    end
  end

endmodule

// Ring errors and interrupt status clears
module dl_regs_cover (
    input logic clk,
    input logic rst_n,
    input logic [`DL_NCELLS-1:0] cell_write,
    input logic [4:0] write_word,
    input logic [31:0] wdata,
    input logic [`DL_NCELLS-1:0] irq_cmpl_set,
    input logic [`DL_NCELLS-1:0] irq_dlmiss_set,
    input logic [`DL_NCELLS-1:0] jobq_err_hit,
    input logic [`DL_NCELLS-1:0] cmpl_err_hit,
    input logic [`DL_CODE_W-1:0] jobq_err_code,
    input logic [`DL_CODE_W-1:0] cmpl_err_code,
    input logic [`DL_NCELLS-1:0] doorbell_overrun
);

  localparam logic [4:0] REG_IRQ_STATUS = 5'h12;
  localparam logic [4:0] REG_DRING_PROD = 5'h0B;

  covergroup cg_ring_error with function sample (logic [7:0] code);
    cp_code : coverpoint code {
      bins desc_read = {8'h80};
      bins desc_window = {8'h81};
      bins cring_write = {8'h82};
      bins cring_window = {8'h83};
      bins doorbell = {8'h84};
    }
  endgroup

  covergroup cg_irq_clear with function sample (logic [2:0] cleared);
    cp_w1c_meets_event : coverpoint cleared {
      bins completion = {3'b001};
      bins ring_error = {3'b010};
      bins deadline = {3'b100};
    }
  endgroup

  cg_ring_error ring_error_cover = new;
  cg_irq_clear irq_clear_cover = new;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < `DL_NCELLS; n++) begin
        logic [2:0] events;
        events = {irq_dlmiss_set[n], jobq_err_hit[n] || cmpl_err_hit[n], irq_cmpl_set[n]};
        if (jobq_err_hit[n]) begin
          ring_error_cover.sample(jobq_err_code);
        end
        if (cmpl_err_hit[n]) begin
          ring_error_cover.sample(cmpl_err_code);
        end
        if (cell_write[n] && write_word == REG_DRING_PROD && doorbell_overrun[n]) begin
          ring_error_cover.sample(8'h84);
        end
        if (cell_write[n] && write_word == REG_IRQ_STATUS) begin
          for (int bit_index = 0; bit_index < 3; bit_index++) begin
            if (wdata[bit_index] && events[bit_index]) begin
              irq_clear_cover.sample(3'(1 << bit_index));
            end
          end
        end
      end
    end
  end

endmodule

// Rings, aborts and deadlines of one cell
module dl_jobq_cell_cover (
    input logic clk,
    input logic rst_n,
    input logic abort_start,
    input logic [2:0] slot0_state,
    input logic [2:0] slot1_state,
    input logic [`DL_RING_IDX_W-1:0] posted,
    input logic can_reserve,
    input logic [`DL_RING_IDX_W-1:0] dring_size,
    input logic [`DL_RING_IDX_W-1:0] cons_entry,
    input logic cons_step,
    input logic [`DL_RING_IDX_W-1:0] cring_size,
    input logic [`DL_RING_IDX_W-1:0] cring_prod,
    input logic [1:0] deadline_due,
    input logic completion_issue,
    input logic completion_slot
);

  localparam logic [2:0] JOB_FETCH = 3'd1;
  localparam int IW = `DL_RING_IDX_W;

  covergroup cg_ring with function sample (
      logic cring_full, logic dring_wrap, logic cring_wrap, logic abort_fetch, logic deadline_meets);
    cp_cring_full : coverpoint cring_full {bins hit = {1'b1};}
    cp_dring_wrap : coverpoint dring_wrap {bins hit = {1'b1};}
    cp_cring_wrap : coverpoint cring_wrap {bins hit = {1'b1};}
    cp_abort_fetch : coverpoint abort_fetch {bins hit = {1'b1};}
    cp_deadline_meets_completion : coverpoint deadline_meets {bins hit = {1'b1};}
  endgroup

  cg_ring ring_cover = new;

  logic [IW-1:0] cring_prod_reg;
  wire [IW-1:0] cring_mask = cring_size | (cring_size - IW'(1));
  wire cring_step = ((cring_prod - cring_prod_reg) & cring_mask) == IW'(1);

  always_ff @(posedge clk) begin
    cring_prod_reg <= cring_prod;
    if (rst_n) begin
      ring_cover.sample(posted != '0 && !can_reserve,
                        cons_step && cons_entry == dring_size - IW'(1),
                        cring_step && (cring_prod & (cring_size - IW'(1))) == '0,
                        abort_start && (slot0_state == JOB_FETCH || slot1_state == JOB_FETCH),
                        completion_issue && deadline_due[completion_slot]);
    end
  end

endmodule

// Channel block size of every turn
module dl_jobq_cover (
    input logic clk,
    input logic rst_n,
    input logic turn_pick,
    input logic [`DL_CHBLK_W-1:0] turn_chblk,
    input logic fifo_full
);

  covergroup cg_chblk with function sample (logic [1:0] chblk);
    cp_chblk : coverpoint chblk {
      bins prb1 = {2'd0};
      bins prb2 = {2'd1};
      bins prb4 = {2'd2};
    }
  endgroup

  covergroup cg_jobq_full with function sample (logic full);
    cp_block_fifo_full : coverpoint full {bins hit = {1'b1};}
  endgroup

  cg_chblk chblk_cover = new;
  cg_jobq_full full_cover = new;

  always_ff @(posedge clk) begin
    if (rst_n && turn_pick) begin
      chblk_cover.sample(turn_chblk);
    end
    if (rst_n && fifo_full) begin
      full_cover.sample(fifo_full);
    end
  end

endmodule

// Budget pool of dl_las
module dl_las_cover (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic las,
    input logic [`DL_ITERS_W-1:0] allowance,
    input logic [`DL_CAP_W-1:0] cap,
    input logic wait_pool,
    input logic resolved_partial
);

  covergroup cg_budget with function sample (logic partial, logic exhausted, logic waiting);
    cp_partial_allowance : coverpoint partial {bins hit = {1'b1};}
    cp_zero_allowance : coverpoint exhausted {bins hit = {1'b1};}
    cp_pool_wait : coverpoint waiting {bins hit = {1'b1};}
  endgroup

  cg_budget budget_cover = new;

  always_ff @(posedge clk) begin
    // A partial allowance comes at dispatch, or for a parked RE when the pool decides it
    if (rst_n && ((las && (take || wait_pool)) || resolved_partial)) begin
      budget_cover.sample((las && take && allowance != '0 && allowance < `DL_ITERS_W'(cap)) || resolved_partial,
                          las && take && allowance == '0, las && wait_pool);
    end
  end

endmodule

// Search contexts of one engine
module dl_las_engine_cover (
    input logic clk,
    input logic rst_n,
    input logic [15:0] ctx_valid,
    input logic [15:0] ctx_killed,
    input logic kill_valid
);

  covergroup cg_engine with function sample (logic all_busy, logic kill_held);
    cp_contexts_full : coverpoint all_busy {bins hit = {1'b1};}
    cp_kill_with_contexts : coverpoint kill_held {bins hit = {1'b1};}
  endgroup

  cg_engine engine_cover = new;

  always_ff @(posedge clk) begin
    if (rst_n && (&ctx_valid || kill_valid)) begin
      engine_cover.sample(&ctx_valid, kill_valid && (ctx_valid & ctx_killed) != '0);
    end
  end

endmodule

// Step clamps of one search lane
module dl_las_lane_cover (
    input logic clk,
    input logic enable,
    input logic [1:0] qm,
    input logic clamp_up,
    input logic clamp_down
);

  covergroup cg_lane_clamp with function sample (logic [1:0] qm, logic up);
    cp_qm : coverpoint qm {
      bins qpsk = {`DL_QM_QPSK};
      bins qam256 = {`DL_QM_256QAM};
    }
    cp_edge : coverpoint up {
      bins lower = {1'b0};
      bins upper = {1'b1};
    }
    x_qm_edge : cross cp_qm, cp_edge;
  endgroup

  cg_lane_clamp clamp_cover = new;

  always_ff @(posedge clk) begin
    if (enable && (clamp_up || clamp_down)) begin
      clamp_cover.sample(qm, clamp_up);
    end
  end

endmodule

bind dl_top dl_top_cover #(
    .N_LAYERS(N_LAYERS)
) u_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_valid(cmp_valid),
    .cmp_ready(cmp_ready),
    .cmp_status(cmp_status),
    .cmp_code(cmp_code),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk_layers(blk_layers),
    .blk_qm(blk_qm),
    .blk_noise(blk_noise),
    .blk_job(blk_job),
    .chan_singular_valid(chan_singular_valid),
    .chan_singular_job(chan_singular_job),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);

bind dl_regs dl_regs_cover u_cover_regs (
    .clk(clk),
    .rst_n(rst_n),
    .cell_write(cell_write),
    .write_word(write_word),
    .wdata(wdata),
    .irq_cmpl_set(irq_cmpl_set),
    .irq_dlmiss_set(irq_dlmiss_set),
    .jobq_err_hit(jobq_err_hit),
    .cmpl_err_hit(cmpl_err_hit),
    .jobq_err_code(jobq_err_code),
    .cmpl_err_code(cmpl_err_code),
    .doorbell_overrun(doorbell_overrun)
);

// A deadline is due in the cycle its age first reaches it, which is when the miss would count
bind dl_jobq_cell dl_jobq_cell_cover u_cover_cell (
    .clk(clk),
    .rst_n(rst_n),
    .abort_start(abort_start),
    .slot0_state(slot_state[0]),
    .slot1_state(slot_state[1]),
    .posted(posted),
    .can_reserve(can_reserve),
    .dring_size(dring_size),
    .cons_entry(cons_entry),
    .cons_step(cons_step_fetch || cons_step_unread),
    .cring_size(cring_size),
    .cring_prod(cring_prod),
    .deadline_due({g_slot[1].u_slot.deadline_due, g_slot[0].u_slot.deadline_due}),
    .completion_issue(cmp_take_slot),
    .completion_slot(cmp_slot_sel)
);

bind dl_jobq dl_jobq_cover u_cover_jobq (
    .clk(clk),
    .rst_n(rst_n),
    .turn_pick(turn_pick),
    .turn_chblk(c_turn_chblk[turn_pick_cell]),
    .fifo_full(u_seq.fifo_full)
);

bind dl_las dl_las_cover u_cover_las (
    .clk(clk),
    .rst_n(rst_n),
    .take(dispatch),
    .las(in_las),
    .allowance(in_allowance),
    .cap(in_cap_reg),
    .wait_pool(park_valid),
    .resolved_partial(pool_resolve_valid && pool_resolve_final && pool_resolve_allowance != '0 &&
                      pool_resolve_allowance < `DL_ITERS_W'(u_pool.cap_reg[pool_resolve_job]))
);

// A context is killed when it holds a job of the kill broadcast
bind dl_las_engine dl_las_engine_cover u_cover_engine (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_valid(ctx_valid_reg),
    .ctx_killed({
      ctx_job_reg[15] == kill_job, ctx_job_reg[14] == kill_job, ctx_job_reg[13] == kill_job,
      ctx_job_reg[12] == kill_job, ctx_job_reg[11] == kill_job, ctx_job_reg[10] == kill_job,
      ctx_job_reg[9] == kill_job, ctx_job_reg[8] == kill_job, ctx_job_reg[7] == kill_job,
      ctx_job_reg[6] == kill_job, ctx_job_reg[5] == kill_job, ctx_job_reg[4] == kill_job,
      ctx_job_reg[3] == kill_job, ctx_job_reg[2] == kill_job, ctx_job_reg[1] == kill_job,
      ctx_job_reg[0] == kill_job
    }),
    .kill_valid(kill_valid)
);

bind dl_las_lane dl_las_lane_cover u_cover_lane (
    .clk(clk),
    .enable(enable1_reg),
    .qm(qm1_reg),
    .clamp_up(step_free > step_up),
    .clamp_down(step_free < step_down)
);

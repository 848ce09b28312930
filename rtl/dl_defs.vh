// Delos-MIMO shared widths and field positions
`ifndef DL_DEFS_VH
`define DL_DEFS_VH

// Slot and tag widths
`define DL_JOB_W 4
`define DL_SLOT_W 3
`define DL_CELL_W 3
`define DL_RE_W 8
`define DL_TAG_W 6
`define DL_ADDR_W 40
`define DL_DATA_W 512
`define DL_STRB_W 64
`define DL_BEATS_W 9
`define DL_NCELLS 8
`define DL_NJOBS 16
`define DL_NBLOCK_SLOTS 8
`define DL_RING_IDX_W 11

// Field widths shared between units
`define DL_PRB_W 9
`define DL_SYMBOLS_W 4
`define DL_STREAMS_W 6
`define DL_LAYERS_W 5
`define DL_LAYER_MASK_W 16
`define DL_QM_VEC_W 32
`define DL_CHBLK_W 2
`define DL_CAP_W 5
`define DL_ITERS_W 5
`define DL_BUDGET_W 32
`define DL_DEADLINE_W 32
`define DL_WEIGHT_W 4
`define DL_NOISE_W 32
`define DL_STRIDE_W 32
`define DL_TURN_TILES_W 4
`define DL_BLOCK_TILES_W 3
`define DL_LLR_BYTES_W 18
`define DL_TURN_RES_W 16
`define DL_HENTRY_W 3
`define DL_COORD_W 5
`define DL_STATUS_W 8
`define DL_CODE_W 8
`define DL_FLAGS_W 8
`define DL_DEST_W 2
`define DL_DEST_INDEX_W 4
`define DL_WR_TAG_W 9
`define DL_COUNTER_W 32

// AXI
`define DL_AXI_ID_W 5
`define DL_AXIL_ADDR_W 12
`define DL_AXIL_DATA_W 32
`define DL_AXI_RESP_OKAY 2'b00

// Descriptor fields (bit positions in the 512-bit beat, word w at [32w+31:32w])
`define DL_DESC_CELL 2:0
`define DL_DESC_MODE 8
`define DL_DESC_SLOT 31:16
`define DL_DESC_PRB_START 40:32
`define DL_DESC_PRB_COUNT 56:48
`define DL_DESC_SYMBOLS 67:64
`define DL_DESC_STREAMS 77:72
`define DL_DESC_LAYERS 84:80
`define DL_DESC_CHBLK 89:88
`define DL_DESC_QM 127:96
`define DL_DESC_TP 143:128
`define DL_DESC_CAP 148:144
`define DL_DESC_BUDGET 191:160
`define DL_DESC_DEADLINE 223:192
`define DL_DESC_LLR_STRIDE 255:224
`define DL_DESC_IQ_LO 287:256
`define DL_DESC_H_LO 319:288
`define DL_DESC_NOISE_LO 351:320
`define DL_DESC_LLR_LO 383:352
`define DL_DESC_SINR_LO 415:384
`define DL_DESC_IQ_HI 423:416
`define DL_DESC_H_HI 431:424
`define DL_DESC_NOISE_HI 439:432
`define DL_DESC_LLR_HI 447:440
`define DL_DESC_SINR_HI 455:448
`define DL_DESC_RSVD14 479:456
`define DL_DESC_TAG 511:480

// Modes and codes
`define DL_MODE_MMSE 1'b0
`define DL_MODE_LAS 1'b1
`define DL_QM_QPSK 2'd0
`define DL_QM_16QAM 2'd1
`define DL_QM_64QAM 2'd2
`define DL_QM_256QAM 2'd3

// Completion status
`define DL_ST_OK 8'd0
`define DL_ST_DESC_ERR 8'd1
`define DL_ST_READ_ERR 8'd2
`define DL_ST_WRITE_ERR 8'd3
`define DL_ST_WINDOW_ERR 8'd4
`define DL_ST_ABORTED 8'd5
`define DL_ST_DEADLINE_KILL 8'd6

// Error codes in completion C0[15:8]
`define DL_ERR_NONE 8'h00
`define DL_ERR_CELL_MISMATCH 8'h01
`define DL_ERR_RESERVED 8'h02
`define DL_ERR_PRB_START 8'h03
`define DL_ERR_PRB_COUNT 8'h04
`define DL_ERR_PRB_RANGE 8'h05
`define DL_ERR_SYMBOLS 8'h06
`define DL_ERR_STREAMS 8'h07
`define DL_ERR_LAYERS 8'h08
`define DL_ERR_LAYERS_STREAMS 8'h09
`define DL_ERR_CHBLK 8'h0A
`define DL_ERR_CAP 8'h0B
`define DL_ERR_UNUSED_LAYER 8'h0C
`define DL_ERR_ADDR_ALIGN 8'h0D
`define DL_ERR_STRIDE_ALIGN 8'h0E
`define DL_ERR_STRIDE_SMALL 8'h0F
`define DL_ERR_WIN_IQ 8'h10
`define DL_ERR_WIN_H 8'h11
`define DL_ERR_WIN_NOISE 8'h12
`define DL_ERR_WIN_LLR 8'h13
`define DL_ERR_WIN_SINR 8'h14
`define DL_ERR_WIN_BURST 8'h18
`define DL_ERR_READ_IQ 8'h20
`define DL_ERR_READ_H 8'h21
`define DL_ERR_READ_NOISE 8'h22
`define DL_ERR_WRITE 8'h30
`define DL_ERR_ABORT_READ 8'h50
`define DL_ERR_ABORT_UNREAD 8'h51
`define DL_ERR_DEADLINE 8'h60

// Ring error codes in cell ERR_CODE
`define DL_RERR_DESC_READ 8'h80
`define DL_RERR_DESC_WINDOW 8'h81
`define DL_RERR_CMPL_WRITE 8'h82
`define DL_RERR_CMPL_WINDOW 8'h83
`define DL_RERR_PROD_OVERRUN 8'h84

// Descriptor reserved bits per word
`define DL_DESC_W0_RSVD 32'h0000FEF8
`define DL_DESC_W1_RSVD 32'hFE00FE00
`define DL_DESC_W2_RSVD 32'hFCE0C0F0
`define DL_DESC_W4_RSVD 32'hFFE00000
`define DL_DESC_W14_RSVD 32'hFFFFFF00

// Read and write DMA destinations and sources
`define DL_RD_DESC 2'd0
`define DL_RD_HSTORE 2'd1
`define DL_RD_IQ 2'd2
`define DL_RD_NOISE 2'd3
`define DL_WR_TILE 1'b0
`define DL_WR_CMPL 1'b1

// Numerics widths
`define DL_GZ_W 24
`define DL_Z_W 34
`define DL_C_W 31
`define DL_D_W 5
`define DL_X_W 16
`define DL_X_FRAC 10
`define DL_HS_W 16
`define DL_A_W 16
`define DL_LAMBDA_STEP_W 6
`define DL_F_W 41
`define DL_RCP_W 16
`define DL_RCP_E_W 6
`define DL_SCALE_E_W 7
`define DL_MU_W 24
`define DL_LLR_W 8
`define DL_SINR_W 16
`define DL_QM_W 2
`define DL_COORD_BITS 4
`define DL_PAM_LEVELS 16
`define DL_RE_LLR_W (2 * `DL_COORD_BITS * `DL_LLR_W)
`define DL_NOISE_FRAC 4

// Completion record and coalescing fields
`define DL_REC_W 256
`define DL_REC_TAG_W 32
`define DL_REC_SLOT_W 16
`define DL_REC_WORD_W 32
`define DL_REC_ENTRY_SHIFT 5
`define DL_BEAT_SHIFT 6
`define DL_COALESCE_W 32
`define DL_COALESCE_COUNT_W 8
`define DL_COALESCE_TIMER_W 24

// dl_jobq job geometry, tile and H block sizes in KiB
`define DL_CELL_SLOTS 2
`define DL_KIB_SHIFT 10
`define DL_TILE_KIB_W 5
`define DL_TILE_STRIDE_W 15
`define DL_BLOCK_KIB_W 2
`define DL_H_BEATS_W 6
`define DL_TILE_LLR_BYTES_W 15

// dl_tile
`define DL_TURN_INDEX_W 3
`define DL_TURN_TILES 8
`define DL_STAGE_GROUPS 336
`define DL_STAGE_GROUP_W 9
`define DL_STAGE_BANKS 8
`define DL_ROW_GROUPS_W 4
`define DL_TURN_GROUPS_W 8
`define DL_TURN_RES_COUNT_W 11
`define DL_SINR_REC_W 256
`define DL_SINR_ADDR_W 6
`define DL_LAYER_INDEX_W 4
`define DL_PACK_COUNT_W 4
`define DL_PACK_ROOM_W 5
`define DL_ROW_OFFSET_W 6
`define DL_H_BEAT_W 6

// dl_dma
`define DL_BURST_LEN_W 4
`define DL_AXI_LEN_W 8
`define DL_AXI_RESP_W 2
`define DL_PAGE_BEAT_W 6
`define DL_BEAT_OFFSET_W 6
`define DL_WR_SRC_N 2

// dl_chan
`define DL_CHAN_RAW_W 40
`define DL_CHAN_LAMBDA_W 38
`define DL_CHAN_LAMBDA_FRAC 8
`define DL_CHAN_SIGMA2_W 48
`define DL_CHAN_COL_SHIFT_W 6
`define DL_CHAN_BLOCK_SHIFT_W 9
`define DL_CHAN_C_EXP_W 8
`define DL_CHAN_XSHIFT_W 8
`define DL_CHAN_U_W 33
`define DL_CHAN_L_W 26
`define DL_CHAN_L_FRAC 18
`define DL_CHAN_PIVOT_DROP 12
`define DL_CHAN_A_W 48
`define DL_CHAN_A_SPAN 20
`define DL_CHAN_FRAC_W 7
`define DL_CHAN_SHIFT_W 7
`define DL_CHAN_LANE_W 60
`define DL_CHAN_V_SHIFT 9
`define DL_CHAN_SOURCE_W 2
`define DL_CHAN_SRC_LDL 2'd0
`define DL_CHAN_SRC_A 2'd1
`define DL_CHAN_SRC_GRAM 2'd2
`define DL_CHAN_SLOTS 4
`define DL_CHAN_SPAN_W 2
`define DL_CHAN_SPAN_LOW 2'd0
`define DL_CHAN_SPAN_HIGH 2'd1
`define DL_CHAN_SPAN_FULL 2'd2
`define DL_CHAN_RCP_IN_W 49
`define DL_CHAN_H_BEAT_W 6
`define DL_CHAN_H_WORD_W 32
`define DL_CHAN_BANKS 4
`define DL_CHAN_BANK_W 2
`define DL_CHAN_LAYER_W 4
`define DL_CHAN_SINR_REC_W 256

// dl_mf
`define DL_MF_IQ_W 16
`define DL_MF_CT_W 16
`define DL_MF_CT_FRAC 10
`define DL_MF_SUM_W 48
`define DL_MF_GD_W 34
`define DL_MF_OPS 3

`endif

`verilator_config
// Lint waivers for the shipped builds, each with its reason. Every one is a
// value kept wider than the bits read from it, or a value carried for the record.

// dl_top: MF_COLS documents the streams per dl_mf cycle for software and the file lists
lint_off -rule UNUSEDPARAM -file "*/dl_top.v" -match "*'MF_COLS'*"

// dl_chan: the cell travels with the block command, nothing in dl_chan depends on it
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan.v" -match "*'blk_cell'*"
// dl_chan_gentry, dl_chan_lscale, dl_mf_result_layer: the top bits of a shifted rounding word are sign copies
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gentry.v" -match "*'shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_lscale.v" -match "*'shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_mf_result_layer.v" -match "*'shifted'*"
// dl_chan_gentry: G fits 24 bits once the block shift is applied
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gentry.v" -match "*'rounded_re'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gentry.v" -match "*'rounded_im'*"
// dl_chan_lambda: the regularizer is limited to 2^38 - 1 by its rounding
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_lambda.v" -match "*'limited'*"

// dl_chan_coef, dl_chan_front, dl_chan_gram, dl_chan_ldl, dl_chan_layer: layer counts never exceed N_LAYERS
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_coef.v" -match "*'layers_all'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gram.v" -match "*'layers_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ldl.v" -match "*'layers_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_front.v" -match "*'layers'*"
// dl_chan_front: the regularizer takes the QAM orders of the N_LAYERS layers only
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_front.v" -match "*'qm'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_layer.v" -match "*'layers_reg'*"
// dl_chan_coef: row shifts lie in -128..127
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_coef.v" -match "*'row_c_shift'*"
// dl_chan_coef, dl_chan_post: only the layer index bits of a coordinate count are used
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_coef.v" -match "*'column_layer_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_coef.v" -match "*'column_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_coef.v" -match "*'row_layer_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_post.v" -match "*'request_layer_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_post.v" -match "*'out_index_wide'*"
// dl_chan_ldl, dl_chan_wstore: a factor RAM is as deep as its column or row, so its address is the low bits of the offset
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ldl.v" -match "*'m_word'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ldl.v" -match "*'u_word'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ldl.v" -match "*'u_rd_word'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ldl.v" -match "*'l_word'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ldl.v" -match "*'l_rd_word'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_wstore.v" -match "*'w_rd_word'*"
// dl_chan_ainv: a W word holds two columns, so the last used word is the last column over two
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ainv.v" -match "*'last_column'*"
// dl_chan_ldl: the U RAMs hold M as G words sign-extended to the width of U
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ldl.v" -match "*'op_m_word'*"
// dl_chan_ainv, dl_chan_gram: the array's tags are as wide as the factorization's, the A entries
// and Gram passes use the low bits, and a Gram sum fits the low bits of a group sum
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_ainv.v" -match "*'res_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gram.v" -match "*'mac_res_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gram.v" -match "*'mac_res_re'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gram.v" -match "*'mac_res_im'*"
// dl_chan_gram: the row and column of an entry are taken from the tag of its last pass
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gram.v" -match "*'back_tag'*"
// dl_chan_gram: the bit length of a 34-bit value never reaches 64
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_gram.v" -match "*'peak_length'*"
// dl_chan_layer: the log table index is the eight bits below the leading one
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_layer.v" -match "*'mu_shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_layer.v" -match "*'nu_shifted'*"
// dl_chan_layer: the LLR scale mantissa is 16 bits plus a carry and its exponent 7 bits,
// and the SINR record takes the middle 16 bits of the scaled difference
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_layer.v" -match "*'product_rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_layer.v" -match "*'scale_e'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_chan_layer.v" -match "*'db_biased'*"

// dl_mf_gd_row: grid values stay within -15..15, so the top bit of the magnitude is clear
lint_off -rule UNUSEDSIGNAL -file "*/dl_mf_gd_row.v" -match "*'magnitude'*"
// dl_mf_result_layer: G_T x_T / 2^10 stays far inside the width of z
lint_off -rule UNUSEDSIGNAL -file "*/dl_mf_result_layer.v" -match "*'gtx_wide'*"

// dl_jobq_sched: the rounding bits below a credit's LSB are dropped
lint_off -rule UNUSEDSIGNAL -file "*/dl_jobq_sched.v" -match "*'tile_product'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_jobq_sched.v" -match "*'iter_product'*"

// dl_las: the decision and early-leave probes of the interface specification are read only by testbenches
lint_off -rule UNUSEDSIGNAL -file "*/dl_las.v" -match "*'resolve_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_las.v" -match "*'resolve_job'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_las.v" -match "*'resolve_allowance'*"
lint_off -rule UNUSEDSIGNAL -file "*/dl_las.v" -match "*'early_leave'*"

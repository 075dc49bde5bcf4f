// ============================================================================
// cq_seq_syndrome_binds.sv : checker bind for the syndrome former
// ============================================================================

bind cq_seq_syndrome cq_seq_syndrome_checker #(
    .D(D)
) u_syndrome_checker (
    .clk(clk),
    .rst_n(rst_n),
    .form_valid(form_valid),
    .form_kind(form_kind),
    .form_discarded(form_discarded),
    .form_first(form_first),
    .form_basis(form_basis),
    .form_incomplete(form_incomplete),
    .round_valid(round_valid),
    .round_x(round_x),
    .round_z(round_z),
    .round_skip(round_skip),
    .exp_closed(exp_closed),
    .raw_valid(raw_valid),
    .raw_exp(raw_exp),
    .raw_logical(raw_logical),
    .raw_aborted(raw_aborted),
    .raw_rounds(raw_rounds),
    .ev_round(ev_round),
    .ev_incomplete(ev_incomplete)
);

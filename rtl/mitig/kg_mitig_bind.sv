// ============================================================================
// kg_mitig_bind.sv : checker binds for kg_mitig
// ============================================================================

bind kg_mitig kg_mitig_checker checker_inst (.*);

bind kg_mitig_notch kg_mitig_notch_checker #(
    .STEPS        (STEPS),
    .STEP_WINDOW  (STEP_WINDOW),
    .STEP_SETTINGS(STEP_SETTINGS)
) notch_checker_inst (.*);

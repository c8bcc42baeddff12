// =============================================================================
// tb_top_public.vlt : signals of the top-level harness open to the test
// =============================================================================

`verilator_config

public_flat_rw -module "tb_top" -var "*"

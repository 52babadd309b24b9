`verilator_config
// The bench and the macro models are not measured
coverage_off -file "dv/*"

// Per-core units kept as modules of their own instead of flattened into the
// top. Instances with equal parameters share their code, so the generated
// code shrinks. Coverage is kept by source line, so no figure changes.
no_inline -module "skh_l1tlb"
no_inline -module "skh_txset"
no_inline -module "skh_txctl"

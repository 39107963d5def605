`verilator_config

// Shared leaf blocks stay one class each instead of being copied into every
// instance, which keeps the generated model small enough to compile.
no_inline -module "rsf_ram_sp"
no_inline -module "rsf_ram_1r1w"

// A class alone still leaves one copy of the logic per instance, because Verilator orders
// and optimizes the whole design at once and pulls the XOR networks into the callers. The
// full build therefore compiles these blocks as separate models, once per parameter set.
// Blocks with a type parameter cannot be marked: Verilator fails on a struct type parameter
// of a hierarchical block.
hier_block -module "rsf_secded_enc"
hier_block -module "rsf_secded_dec"
hier_block -module "rsf_crc32"

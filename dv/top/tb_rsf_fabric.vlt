`verilator_config

// Shared leaf blocks stay one class each instead of being copied into every
// instance, which keeps the generated model small enough to compile.
no_inline -module "rsf_ram_sp"
no_inline -module "rsf_ram_1r1w"
no_inline -module "rsf_secded_enc"
no_inline -module "rsf_secded_dec"
no_inline -module "rsf_crc32"

`verilator_config

// Shared leaf blocks stay one class each instead of being copied into every
// instance, which keeps the generated model small enough to compile.
no_inline -module "rsf_ram_sp"
no_inline -module "rsf_ram_1r1w"
no_inline -module "rsf_secded_enc"
no_inline -module "rsf_secded_dec"
no_inline -module "rsf_crc32"

// Keep the syndrome and parity as variables. Otherwise Verilator substitutes their XOR
// trees into every word of the corrected data, which triples the generated code of the
// transfer stage (71 MB against 23 MB of C++ for one full-size instance).
public_flat_rd -module "rsf_secded_dec" -var "syndrome"
public_flat_rd -module "rsf_secded_dec" -var "parity_error"

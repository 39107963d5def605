`verilator_config
// Keep one copy of the decoder and CRC code instead of one per instance, to cut build time.
no_inline -module "rsf_secded_dec"
no_inline -module "rsf_secded_enc"
no_inline -module "rsf_crc32"

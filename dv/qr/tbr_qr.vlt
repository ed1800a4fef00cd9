`verilator_config
// Keep the CORDIC stages out of line, which cuts the generated code and the
// bench's build time.
no_inline -module "tbr_qr_cordic"

// Host and scrub to ECC: write encode, read return, decoded lines, device marks
interface oxl_ecc_if;
  import oxl_pkg::*;

  // host to encoder
  logic              enc_valid;
  logic [LINE_W-1:0] enc_data;

  // host to decoder
  logic      ret_valid;
  ret_info_t ret;

  // decoder to host
  logic     dec_valid;
  dec_out_t dec;

  // decoded tag as per-structure selects, zero without dec_valid
  logic [ROB_DEPTH-1:0] dec_rob_sel;
  logic [ WQ_DEPTH-1:0] dec_merge_sel;

  // scrub to decoder and host
  logic [RANKS-1:0]            mark_valid;
  logic [RANKS-1:0][DEV_W-1:0] mark_dev;

  modport host(output enc_valid, output enc_data, output ret_valid, output ret, input dec_valid,
               input dec, input dec_rob_sel, input dec_merge_sel, input mark_valid, input mark_dev);
  modport ecc(input enc_valid, input enc_data, input ret_valid, input ret, output dec_valid,
              output dec, output dec_rob_sel, output dec_merge_sel, input mark_valid, input mark_dev);
  modport scrub(output mark_valid, output mark_dev);
endinterface

// Widths of the rotation array of tbr_rot.
package tbr_rot_pkg;

  localparam int ROT_PROD_W = 32;
  localparam int ROT_ACC_W = 36;

  typedef logic signed [ROT_PROD_W-1:0] rot_prod_t;
  typedef logic signed [ROT_ACC_W-1:0] rot_acc_t;

endpackage

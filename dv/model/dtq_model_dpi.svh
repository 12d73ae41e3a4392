// =============================================================================
// dtq_model_dpi.svh : DPI-C imports of the reference model
// =============================================================================

`ifndef DTQ_MODEL_DPI_SVH
`define DTQ_MODEL_DPI_SVH

// Model state
import "DPI-C" function void dtq_model_clear();
import "DPI-C" function int dtq_model_set_image(
  input int          set_id,
  input int unsigned words []
);
import "DPI-C" function void dtq_model_set_dz(
  input int intra,
  input int inter
);

// One job; arrays hold the coded region in raster order (size >= region)
import "DPI-C" function int dtq_model_job(
  input  int          set_id,
  input  int          tag,
  input  int          log2w,
  input  int          log2h,
  input  int          comp,
  input  int          qp,
  input  int          intra,
  input  int          ts,
  input  int          scaling_id,
  input  int          method,
  input  shortint     coef      [],
  output shortint     level     [],
  output shortint     recon     [],
  output int unsigned metric    []
);

// Job validation alone
import "DPI-C" function int dtq_model_validate(
  input int set_id,
  input int log2w,
  input int log2h,
  input int comp,
  input int qp,
  input int intra,
  input int ts,
  input int scaling_id,
  input int method
);

// Exact rate (U24.8 bits) of a level array
import "DPI-C" function int dtq_model_rate(
  input  int          set_id,
  input  int          log2w,
  input  int          log2h,
  input  int          comp,
  input  int          qp,
  input  int          intra,
  input  int          ts,
  input  int          scaling_id,
  input  int          method,
  input  shortint     level     [],
  output int unsigned rate
);

// Decoder-side reconstruction of a level array
import "DPI-C" function int dtq_model_dequant(
  input  int      set_id,
  input  int      log2w,
  input  int      log2h,
  input  int      comp,
  input  int      qp,
  input  int      intra,
  input  int      ts,
  input  int      scaling_id,
  input  int      method,
  input  shortint level     [],
  output shortint recon     []
);

// Job lambda (U32.16)
import "DPI-C" function longint unsigned dtq_model_lambda(
  input int set_id,
  input int log2w,
  input int log2h,
  input int comp,
  input int qp,
  input int intra,
  input int ts,
  input int scaling_id,
  input int method
);

// Quantizer parameters (dtq_qparam_t): bit_depth, qp_prime, shift_p, rem_m,
// gamma, bd_shift, dz_offset, zero_thr, lambda[31:0], lambda[47:32],
// inv_lambda_mant, inv_lambda_exp, dist_scale_mant, dist_scale_exp
import "DPI-C" function int dtq_model_qparams(
  input  int set_id,
  input  int log2w,
  input  int log2h,
  input  int comp,
  input  int qp,
  input  int intra,
  input  int ts,
  input  int scaling_id,
  input  int method,
  output int fields    []
);

// Weights of one CG, element 4y + x
import "DPI-C" function int dtq_model_weights(
  input  int           set_id,
  input  int           log2w,
  input  int           log2h,
  input  int           ts,
  input  int           scaling_id,
  input  int           cg_x,
  input  int           cg_y,
  output byte unsigned weights   []
);

// Candidates of one coefficient; entry 2 * qz + parity is cand[qz][parity]
import "DPI-C" function int dtq_model_candidates(
  input  int              set_id,
  input  int              log2w,
  input  int              log2h,
  input  int              comp,
  input  int              qp,
  input  int              intra,
  input  int              ts,
  input  int              scaling_id,
  input  int              method,
  input  int              max_mag,
  input  int              coef,
  input  int              weight,
  output int              valid     [],
  output int              level     [],
  output longint unsigned cost      [],
  output int              qerr      [],
  output longint unsigned dist_zero,
  output int              qerr_zero,
  output int              zero_ok,
  output int              fb
);

// Joint Cb-Cr twins of the job functions; with joint = 0 each equals its
// ordinary twin, and coef_cr is not read
import "DPI-C" function int dtq_model_joint_job(
  input  int          set_id,
  input  int          tag,
  input  int          log2w,
  input  int          log2h,
  input  int          comp,
  input  int          qp,
  input  int          intra,
  input  int          ts,
  input  int          scaling_id,
  input  int          method,
  input  int          joint,
  input  int          csign,
  input  shortint     coef      [],
  input  shortint     coef_cr   [],
  output shortint     level     [],
  output shortint     recon     [],
  output int unsigned metric    []
);

import "DPI-C" function int dtq_model_joint_validate(
  input int set_id,
  input int log2w,
  input int log2h,
  input int comp,
  input int qp,
  input int intra,
  input int ts,
  input int scaling_id,
  input int method,
  input int joint,
  input int csign
);

import "DPI-C" function int dtq_model_joint_rate(
  input  int          set_id,
  input  int          log2w,
  input  int          log2h,
  input  int          comp,
  input  int          qp,
  input  int          intra,
  input  int          ts,
  input  int          scaling_id,
  input  int          method,
  input  int          joint,
  input  int          csign,
  input  shortint     level     [],
  output int unsigned rate
);

import "DPI-C" function int dtq_model_joint_dequant(
  input  int      set_id,
  input  int      log2w,
  input  int      log2h,
  input  int      comp,
  input  int      qp,
  input  int      intra,
  input  int      ts,
  input  int      scaling_id,
  input  int      method,
  input  int      joint,
  input  int      csign,
  input  shortint level     [],
  output shortint recon     []
);

import "DPI-C" function longint unsigned dtq_model_joint_lambda(
  input int set_id,
  input int log2w,
  input int log2h,
  input int comp,
  input int qp,
  input int intra,
  input int ts,
  input int scaling_id,
  input int method,
  input int joint,
  input int csign
);

import "DPI-C" function int dtq_model_joint_qparams(
  input  int set_id,
  input  int log2w,
  input  int log2h,
  input  int comp,
  input  int qp,
  input  int intra,
  input  int ts,
  input  int scaling_id,
  input  int method,
  input  int joint,
  input  int csign,
  output int fields    []
);

// Joint coefficients of count positions in raster order, saturation flag and
// orthogonal total
import "DPI-C" function void dtq_model_joint_block(
  input  int              joint,
  input  int              csign,
  input  int              count,
  input  shortint         cb   [],
  input  shortint         cr   [],
  output shortint         coef [],
  output int              sat,
  output longint unsigned orth
);

// Joint block with the remainder rho of every position and the total P
import "DPI-C" function void dtq_model_joint_remainder(
  input  int              joint,
  input  int              csign,
  input  int              count,
  input  shortint         cb   [],
  input  shortint         cr   [],
  output shortint         coef [],
  output byte             rem  [],
  output int              sat,
  output longint unsigned orth,
  output longint          psum
);

// Reported D from E, P, Q and orth by the joint mode (E for mode 0)
import "DPI-C" function longint unsigned dtq_model_joint_distortion(
  input int              joint,
  input longint unsigned energy,
  input longint          psum,
  input longint          qsum,
  input longint unsigned orth
);

// Candidates of a joint coefficient c' with its remainder rho (rem is not
// read for joint = 0)
import "DPI-C" function int dtq_model_joint_candidates(
  input  int              set_id,
  input  int              log2w,
  input  int              log2h,
  input  int              comp,
  input  int              qp,
  input  int              intra,
  input  int              ts,
  input  int              scaling_id,
  input  int              method,
  input  int              joint,
  input  int              csign,
  input  int              max_mag,
  input  int              coef,
  input  int              rem,
  input  int              weight,
  output int              valid     [],
  output int              level     [],
  output longint unsigned cost      [],
  output int              qerr      [],
  output longint unsigned dist_zero,
  output int              qerr_zero,
  output int              zero_ok,
  output int              fb
);

`endif

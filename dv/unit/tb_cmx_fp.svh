// ============================================================================
// tb_cmx_fp.svh : shared reference imports and stimulus of the float benches
// ============================================================================

// ============================================================================
// Reference model
// ============================================================================
import "DPI-C" function longint unsigned cmx_fp_ref_add(
  input longint unsigned a,
  input longint unsigned b
);
import "DPI-C" function longint unsigned cmx_fp_ref_mul(
  input longint unsigned a,
  input longint unsigned b
);
import "DPI-C" function longint unsigned cmx_fp_ref_exp2(input longint unsigned d);
import "DPI-C" function longint unsigned cmx_fp_ref_recip(input longint unsigned v);
import "DPI-C" function longint unsigned cmx_fp_ref_rsqrt(input longint unsigned v);
import "DPI-C" function longint unsigned cmx_fp_ref_ceil(input longint unsigned t);
import "DPI-C" function longint unsigned cmx_fp_ref_decode(
  input int fmt,
  input int unsigned raw,
  input int flush,
  output int is_nan,
  output int is_inf,
  output int is_subnormal
);
import "DPI-C" function int unsigned cmx_fp_ref_encode(
  input int fmt,
  input longint unsigned value,
  output int saturated
);
import "DPI-C" function longint cmx_fp_ref_to_fixed(
  input longint unsigned v,
  input int scale
);
import "DPI-C" function longint unsigned cmx_fp_ref_from_fixed(
  input longint sum,
  input int scale
);
import "DPI-C" function real cmx_fp_ref_max_error(input int slot);
import "DPI-C" function int cmx_fp_ref_range_faults();

// Error slots of the reference
localparam int ErrAdd = 0;
localparam int ErrMul = 1;
localparam int ErrExp2 = 2;
localparam int ErrRecip = 3;
localparam int ErrRsqrt = 4;

// ============================================================================
// Clock and result counts
// ============================================================================
logic clk = 1'b0;

always #5 clk = ~clk;

int unsigned checks = 0;
int unsigned errors = 0;

function automatic void note_result(bit pass, string what);
  checks++;
  if (!pass) begin
    errors++;
    if (errors <= 20) $display("ERROR %s", what);
  end
endfunction

// Fails on any mismatch, a reference range fault or a bound above its limit
task automatic finish_report(string name, int slot = -1, real bound = 0.0);
  real worst;
  worst = slot >= 0 ? cmx_fp_ref_max_error(slot) : 0.0;
  if (cmx_fp_ref_range_faults() != 0) begin
    $display("FAIL %s: %0d intermediate values outside their stated ranges", name,
             cmx_fp_ref_range_faults());
  end else if (slot >= 0 && worst > bound) begin
    $display("FAIL %s: reference error %f ULP above the bound %f", name, worst, bound);
  end else if (errors != 0 || checks == 0) begin
    $display("FAIL %s: %0d of %0d checks failed", name, errors, checks);
  end else if (slot >= 0) begin
    $display("PASS %s: %0d checks, worst error against exact %f ULP", name, checks, worst);
  end else begin
    $display("PASS %s: %0d checks", name, checks);
  end
  $finish;
endtask

// ============================================================================
// Operands
// ============================================================================
function automatic cmx_vf_t vf_make(bit sign, int unsigned exponent, int unsigned man);
  return '{sign: sign, exp: VfExpWidth'(exponent), man: VfManWidth'(man)};
endfunction

function automatic cmx_vf_t vf_random(int unsigned exp_lo, int unsigned exp_hi);
  return vf_make($urandom_range(1, 0), $urandom_range(exp_hi, exp_lo), $urandom());
endfunction

// Significands with long runs of ones or zeros reach the rounding corners
function automatic int unsigned man_pattern();
  unique case ($urandom_range(3, 0))
    0: return $urandom();
    1: return 32'h7F_FFFF >> $urandom_range(22, 0);
    2: return (32'h7F_FFFF << $urandom_range(22, 0)) & 32'h7F_FFFF;
    default: return 32'h1 << $urandom_range(22, 0);
  endcase
endfunction

localparam int unsigned SpecialCount = 16;

// Zeros, infinities, NaNs, the range limits and a few ordinary values; a
// zero or NaN with a nonzero fraction is taken as its class
function automatic cmx_vf_t vf_special(int unsigned pick);
  unique case (pick % SpecialCount)
    0: return vf_make(0, 0, 0);
    1: return vf_make(1, 0, 0);
    2: return vf_make(0, 0, 'h12_3456);
    3: return vf_make(0, 1023, 0);
    4: return vf_make(1, 1023, 0);
    5: return vf_make(0, 1023, 'h40_0000);
    6: return vf_make(1, 1023, 'h00_0001);
    7: return vf_make(0, 1, 0);
    8: return vf_make(1, 1, 'h7F_FFFF);
    9: return vf_make(0, 1022, 'h7F_FFFF);
    10: return vf_make(1, 1022, 0);
    11: return vf_make(0, VfBias, 0);
    12: return vf_make(1, VfBias, 0);
    13: return vf_make(0, VfBias - 1, 'h7F_FFFF);
    14: return vf_make(0, VfBias + 8, 0);
    default: return vf_make(1, VfBias + 8, 'h7F_0000);
  endcase
endfunction

function automatic string vf_text(cmx_vf_t v);
  return $sformatf("%0d:%03h:%06h", v.sign, v.exp, v.man);
endfunction

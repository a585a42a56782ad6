package sd_tb_math_pkg;
  import sd_pkg::*;

  localparam real PI = 3.14159265358979323846;

  // Uniform in (0, 1)
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  // Standard normal, Box-Muller. The first draw goes to the radius.
  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic int bits_of(mod_t modulation);
    case (modulation)
      MOD_BPSK: return 1;
      MOD_8PSK: return 3;
      default:  return 2;
    endcase
  endfunction
endpackage

// Bit flips in the record buffer RAMs of the engine under tb_top, one plan per lane
package cnk_rec_ram_probe_pkg;

  localparam int LANES = 2;
  localparam int FLIP_BIT_SINGLE = 3;
  localparam int FLIP_BIT_SECOND = 6;

  typedef enum int {
    PROBE_IDLE,
    PROBE_ARMED,
    PROBE_PENDING,
    PROBE_SET,
    PROBE_READ,
    PROBE_DONE
  } probe_state_e;

  // Set by the testbench
  int bits[LANES];
  int skip[LANES];

  // Kept by the probes
  bit present[LANES];
  probe_state_e state[LANES];
  int writes[LANES];
  int addr[LANES];
  int reads[LANES];
  int lost[LANES];

  function automatic void arm(int lane, int flip_bits, int skip_writes);
    bits[lane]   = flip_bits;
    skip[lane]   = skip_writes;
    state[lane]  = PROBE_ARMED;
    writes[lane] = 0;
    addr[lane]   = 0;
    reads[lane]  = 0;
    lost[lane]   = 0;
  endfunction

endpackage

// ============================================================================
// alc_dpi_pkg.sv : DPI-C imports of the bit-true model
// ============================================================================

package alc_dpi_pkg;

  // ==========================================================================
  // Job context
  // ==========================================================================

  import "DPI-C" function chandle alc_dpi_new();
  import "DPI-C" function void alc_dpi_free(input chandle h);

  // ==========================================================================
  // Profile, descriptor and channel values
  // ==========================================================================

  import "DPI-C" function void alc_dpi_prof_set(
    input chandle h,
    input string  field,
    input int     index,
    input int     value
  );
  import "DPI-C" function void alc_dpi_desc_set(
    input chandle h,
    input string  field,
    input int     value
  );
  import "DPI-C" function void alc_dpi_chan_set(
    input chandle h,
    input int     k,
    input int     stream,
    input int     value
  );

  // ==========================================================================
  // Circulation table of a tap set
  // ==========================================================================

  import "DPI-C" function int alc_dpi_fb_period(input int fb_taps);
  import "DPI-C" function int alc_dpi_circ_row(
    input int fb_taps,
    input int period,
    input int row
  );

  // ==========================================================================
  // Decoding and results
  // ==========================================================================

  import "DPI-C" function int alc_dpi_validate(
    input chandle h,
    input int     max_couples
  );
  import "DPI-C" function int alc_dpi_decode(input chandle h);
  import "DPI-C" function int alc_dpi_ext(
    input chandle h,
    input int     half_iter,
    input int     addr,
    input int     llr
  );
  import "DPI-C" function int alc_dpi_dec(
    input chandle h,
    input int     half_iter,
    input int     k
  );
  import "DPI-C" function int alc_dpi_result(
    input chandle h,
    input string  field
  );
  import "DPI-C" function int alc_dpi_code(
    input chandle h,
    input int     k,
    input int     stream
  );

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  import "DPI-C" function void alc_dpi_info_set(
    input chandle h,
    input int     k,
    input int     z
  );
  import "DPI-C" function int alc_dpi_encode(input chandle h);
  import "DPI-C" function int alc_dpi_cw(
    input chandle h,
    input int     k,
    input int     stream
  );
  import "DPI-C" function void alc_dpi_llr_set(
    input chandle h,
    input int     replica,
    input int     k,
    input int     stream,
    input int     value
  );
  import "DPI-C" function int alc_dpi_stream_bytes(input chandle h);
  import "DPI-C" function int alc_dpi_stream_byte(
    input chandle h,
    input int     replica,
    input int     index
  );
  import "DPI-C" function void alc_dpi_derm(input chandle h);
  import "DPI-C" function int alc_dpi_out_bytes(
    input chandle h,
    input int     which
  );
  import "DPI-C" function int alc_dpi_out_byte(
    input chandle h,
    input int     which,
    input int     index
  );

endpackage

// ============================================================================
// alc_regs_tb.sv : package values for the register header check
// ============================================================================

module alc_regs_tb;

  import alc_pkg::*;

  localparam int unsigned DescBits   = $bits(alc_desc_t);
  localparam int unsigned RecordBits = $bits(alc_record_t);

  typedef logic [DescBits-1:0] image_t;

  int file;

  // ==========================================================================
  // Output lines
  // ==========================================================================

  function automatic void put(string name, int unsigned value);
    $fdisplay(file, "%s 0x%08h", name, value);
  endfunction

  function automatic void put_reg(string name, logic [15:0] offset);
    put(name, {16'h0, offset});
  endfunction

  function automatic void put_indexed(string name, int index, int unsigned value);
    put($sformatf("%s(%0d)", name, index), value);
  endfunction

  // lowest bit and width of the ones in an image
  function automatic void span(input image_t image, output int low, output int count);
    low   = -1;
    count = 0;
    for (int i = 0; i < DescBits; i++) begin
      if (image[i]) begin
        if (low < 0) low = i;
        count++;
      end
    end
  endfunction

  // word, shift and mask of a field, or word and mask of a flag
  function automatic void put_field(string name, image_t image, bit flag);
    int          low;
    int          count;
    int unsigned mask;
    span(image, low, count);
    mask = 32'(((64'd1 << count) - 1) << (low % 32));
    put({name, "_WORD"}, low / 32);
    if (flag) begin
      put(name, mask);
    end else begin
      put({name, "_SHIFT"}, low % 32);
      put({name, "_MASK"}, mask);
    end
  endfunction

  // byte offset and size of a member
  function automatic void put_member(string name, image_t image);
    int low;
    int count;
    span(image, low, count);
    put($sformatf("offsetof(%s)", name), low / 8);
    put($sformatf("sizeof(%s)", name), count / 8);
  endfunction

  // Each macro clears a descriptor or record, sets one member and writes
  // where it landed.
`define FIELD(image, name, member, value, flag) \
    image = '0; \
    image.member = value; \
    put_field(name, image_t'(image), flag);

`define MEMBER(image, name, member) \
    image = '0; \
    image.member = '1; \
    put_member(name, image_t'(image));

  // ==========================================================================
  // Package values
  // ==========================================================================

  initial begin
    string           path;
    alc_desc_t       desc;
    alc_record_t     record;
    alc_status_e     status;
    alc_es_mode_e    es_mode;
    alc_reenc_mode_e reenc_mode;
    alc_stream_e     stream;

    if (!$value$plusargs("OUT=%s", path)) path = "alc_regs_pkg.txt";
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot write %s", path);

    // global registers
    put_reg("ALC_ID", ALC_REG_ID);
    put_reg("ALC_CONFIG", ALC_REG_CONFIG);
    put_reg("ALC_CTRL", ALC_REG_CTRL);
    put_reg("ALC_STATUS", ALC_REG_STATUS);
    put_reg("ALC_IRQ_ENABLE", ALC_REG_IRQ_ENABLE);
    put_reg("ALC_IRQ_STATUS", ALC_REG_IRQ_STATUS);
    put_reg("ALC_ERR_STATUS", ALC_REG_ERR_STATUS);
    put_reg("ALC_ERR_INFO", ALC_REG_ERR_INFO);
    put_reg("ALC_ERR_TAG", ALC_REG_ERR_TAG);
    put_reg("ALC_WDOG_LIMIT", ALC_REG_WDOG_LIMIT);
    put_reg("ALC_CWERR_SLOT", ALC_REG_CWERR_SLOT);
    put_reg("ALC_CWERR_TAG", ALC_REG_CWERR_TAG);
    put_reg("ALC_CORE_BUSY", ALC_REG_CORE_BUSY);
    put("ALC_ID_VALUE", ALC_ID_VALUE);

    // rings
    put("ALC_NUM_RINGS", ALC_NUM_RINGS);
    for (int ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      put_indexed("ALC_RING", ring, int'(ALC_REG_RING_BASE) + ring * int'(ALC_REG_RING_STRIDE));
    end
    put_reg("ALC_CRING", ALC_REG_CRING_BASE);
    put_reg("ALC_RING_BASE_LO", ALC_RING_BASE_LO);
    put_reg("ALC_RING_BASE_HI", ALC_RING_BASE_HI);
    put_reg("ALC_RING_SIZE", ALC_RING_SIZE);
    put_reg("ALC_RING_PROD", ALC_RING_PROD);
    put_reg("ALC_RING_CONS", ALC_RING_CONS);
    put_reg("ALC_RING_CTRL", ALC_RING_CTRL);
    put_reg("ALC_RING_STATUS", ALC_RING_STATUS);

    // profiles
    put("ALC_NUM_PROFILES", ALC_NUM_PROFILES);
    for (int profile = 0; profile < ALC_NUM_PROFILES; profile++) begin
      put_indexed("ALC_PROFILE", profile,
                  int'(ALC_REG_PROFILE_BASE) + profile * int'(ALC_REG_PROFILE_STRIDE));
    end
    put_reg("ALC_PROF_CTRL", ALC_PROF_CTRL);
    put_reg("ALC_PROF_STATUS", ALC_PROF_STATUS);
    put_reg("ALC_PROF_CODE", ALC_PROF_CODE);
    put_reg("ALC_PROF_P0", ALC_PROF_P0);
    for (int r = 0; r < 4; r++) put_indexed("ALC_PROF_Q", r, int'(ALC_PROF_Q0) + 4 * r);
    put_reg("ALC_PROF_CRC_POLY", ALC_PROF_CRC_POLY);
    put_reg("ALC_PROF_CRC_INIT", ALC_PROF_CRC_INIT);
    put_reg("ALC_PROF_CRC_LEN", ALC_PROF_CRC_LEN);
    put_reg("ALC_PROF_CIRC_VALID", ALC_PROF_CIRC_VALID);
    for (int r = 0; r < ALC_MAX_PERIOD; r++) begin
      put_indexed("ALC_PROF_CIRC_ROW", r, int'(ALC_PROF_CIRC_ROW0) + 4 * r);
    end
    for (int i = 0; i < ALC_MAX_ITER / 4; i++) begin
      put_indexed("ALC_PROF_SCALE", i, int'(ALC_PROF_SCALE0) + 4 * i);
    end
    for (int m = 0; m < ALC_NUM_MASKS; m++) begin
      put_indexed("ALC_PROF_MASK_PERIOD", m,
                  int'(ALC_PROF_MASK0) + m * int'(ALC_PROF_MASK_STRIDE));
    end
    put_reg("ALC_PROF_TABLE_END", ALC_PROF_TABLE_END);

    // status codes and modes
    status = status.first();
    do begin
      put(status.name(), int'(status));
      status = status.next();
    end while (status != status.first());
    es_mode = es_mode.first();
    do begin
      put(es_mode.name(), int'(es_mode));
      es_mode = es_mode.next();
    end while (es_mode != es_mode.first());

    // Validation rejects the reserved re-encoding mode, so the header has no
    // name for it.
    reenc_mode = reenc_mode.first();
    do begin
      if (reenc_mode != ALC_REENC_RSVD) put(reenc_mode.name(), int'(reenc_mode));
      reenc_mode = reenc_mode.next();
    end while (reenc_mode != reenc_mode.first());
    stream = stream.first();
    do begin
      put(stream.name(), int'(stream));
      stream = stream.next();
    end while (stream != stream.first());

    // descriptor
    put("ALC_DESC_BYTES", ALC_DESC_BYTES);
    put("sizeof(alc_desc)", DescBits / 8);
    `FIELD(desc, "ALC_DESC_N", n_couples, '1, 1'b0)
    `FIELD(desc, "ALC_DESC_PROFILE", profile, '1, 1'b0)
    `FIELD(desc, "ALC_DESC_MASK", mask, '1, 1'b0)
    `FIELD(desc, "ALC_DESC_ITERATIONS", iterations, '1, 1'b0)
    `FIELD(desc, "ALC_DESC_ES_MODE", es_mode, alc_es_mode_e'(2'b11), 1'b0)
    `FIELD(desc, "ALC_DESC_LLR_WIDTH", llr_width, '1, 1'b0)
    `FIELD(desc, "ALC_DESC_LSB_SCALE", lsb_scale, '1, 1'b0)
    `FIELD(desc, "ALC_DESC_REPLICAS", replicas, '1, 1'b0)
    `FIELD(desc, "ALC_DESC_REENC_MODE", reenc_mode, alc_reenc_mode_e'(2'b11), 1'b0)
    `MEMBER(desc, "alc_desc.tag", tag)
    `MEMBER(desc, "alc_desc.llr_addr", llr_addr)
    `MEMBER(desc, "alc_desc.dec_addr", dec_addr)
    `MEMBER(desc, "alc_desc.code_addr", code_addr)

    // completion record
    put("ALC_RECORD_BYTES", ALC_RECORD_BYTES);
    put("sizeof(alc_record)", RecordBits / 8);
    `FIELD(record, "ALC_REC_STATUS", status, alc_status_e'(8'hFF), 1'b0)
    `FIELD(record, "ALC_REC_RING", ring, '1, 1'b0)
    `FIELD(record, "ALC_REC_SLOT", slot, '1, 1'b0)
    `FIELD(record, "ALC_REC_HALF_ITERS", half_iters, '1, 1'b0)
    `FIELD(record, "ALC_REC_CRC_PASS", crc_pass, 1'b1, 1'b1)
    `FIELD(record, "ALC_REC_ENC_END_ERR", enc_end_err, 1'b1, 1'b1)
    `FIELD(record, "ALC_REC_CRC_CHECKED", crc_checked, 1'b1, 1'b1)
    `FIELD(record, "ALC_REC_CHAN_ERRORS", chan_errors, '1, 1'b0)
    `MEMBER(record, "alc_record.tag", tag)
    `MEMBER(record, "alc_record.crc_value", crc_value)
    $fclose(file);
    $finish;
  end

endmodule

VERSION 5.8 ;
BUSBITCHARS "[]" ;
DIVIDERCHAR "/" ;
UNITS
    DATABASE MICRONS 1000 ;
END UNITS

MACRO alc_siso
  FOREIGN alc_siso 0 0 ;
  CLASS BLOCK ;
  SIZE 153.212 BY 153.212 ;
  PIN clk_i
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  6.048 0 6.072 0.084 ;
    END
  END clk_i
  PIN code_i[0]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  0.768 0 0.792 0.084 ;
    END
  END code_i[0]
  PIN code_i[10]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  0.864 0 0.888 0.084 ;
    END
  END code_i[10]
  PIN code_i[11]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  0.96 0 0.984 0.084 ;
    END
  END code_i[11]
  PIN code_i[12]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 86.304 0.084 86.328 ;
    END
  END code_i[12]
  PIN code_i[13]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 86.592 0.084 86.616 ;
    END
  END code_i[13]
  PIN code_i[14]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 85.536 0.084 85.56 ;
    END
  END code_i[14]
  PIN code_i[15]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 85.728 0.084 85.752 ;
    END
  END code_i[15]
  PIN code_i[16]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 84.096 0.084 84.12 ;
    END
  END code_i[16]
  PIN code_i[17]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 84.192 0.084 84.216 ;
    END
  END code_i[17]
  PIN code_i[18]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 83.904 0.084 83.928 ;
    END
  END code_i[18]
  PIN code_i[19]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 83.808 0.084 83.832 ;
    END
  END code_i[19]
  PIN code_i[1]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.056 0 1.08 0.084 ;
    END
  END code_i[1]
  PIN code_i[20]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 83.136 0.084 83.16 ;
    END
  END code_i[20]
  PIN code_i[21]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 86.016 0.084 86.04 ;
    END
  END code_i[21]
  PIN code_i[22]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 84.864 0.084 84.888 ;
    END
  END code_i[22]
  PIN code_i[2]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.152 0 1.176 0.084 ;
    END
  END code_i[2]
  PIN code_i[3]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.248 0 1.272 0.084 ;
    END
  END code_i[3]
  PIN code_i[4]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.344 0 1.368 0.084 ;
    END
  END code_i[4]
  PIN code_i[5]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.44 0 1.464 0.084 ;
    END
  END code_i[5]
  PIN code_i[6]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.536 0 1.56 0.084 ;
    END
  END code_i[6]
  PIN code_i[7]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.632 0 1.656 0.084 ;
    END
  END code_i[7]
  PIN code_i[8]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.728 0 1.752 0.084 ;
    END
  END code_i[8]
  PIN code_i[9]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  1.824 0 1.848 0.084 ;
    END
  END code_i[9]
  PIN hi_cancel_i
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.384 153.128 60.408 153.212 ;
    END
  END hi_cancel_i
  PIN hi_cfg_i[0]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  70.176 0 70.2 0.084 ;
    END
  END hi_cfg_i[0]
  PIN hi_cfg_i[10]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  64.896 153.128 64.92 153.212 ;
    END
  END hi_cfg_i[10]
  PIN hi_cfg_i[11]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.584 153.128 67.608 153.212 ;
    END
  END hi_cfg_i[11]
  PIN hi_cfg_i[12]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  66.816 153.128 66.84 153.212 ;
    END
  END hi_cfg_i[12]
  PIN hi_cfg_i[13]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  63.456 153.128 63.48 153.212 ;
    END
  END hi_cfg_i[13]
  PIN hi_cfg_i[14]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  65.856 153.128 65.88 153.212 ;
    END
  END hi_cfg_i[14]
  PIN hi_cfg_i[15]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  65.76 153.128 65.784 153.212 ;
    END
  END hi_cfg_i[15]
  PIN hi_cfg_i[16]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  65.664 153.128 65.688 153.212 ;
    END
  END hi_cfg_i[16]
  PIN hi_cfg_i[17]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.008 153.128 67.032 153.212 ;
    END
  END hi_cfg_i[17]
  PIN hi_cfg_i[18]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  66.912 153.128 66.936 153.212 ;
    END
  END hi_cfg_i[18]
  PIN hi_cfg_i[19]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.776 153.128 67.8 153.212 ;
    END
  END hi_cfg_i[19]
  PIN hi_cfg_i[1]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  69.312 0 69.336 0.084 ;
    END
  END hi_cfg_i[1]
  PIN hi_cfg_i[20]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.392 153.128 67.416 153.212 ;
    END
  END hi_cfg_i[20]
  PIN hi_cfg_i[21]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.296 153.128 67.32 153.212 ;
    END
  END hi_cfg_i[21]
  PIN hi_cfg_i[22]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.2 153.128 67.224 153.212 ;
    END
  END hi_cfg_i[22]
  PIN hi_cfg_i[23]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.104 153.128 67.128 153.212 ;
    END
  END hi_cfg_i[23]
  PIN hi_cfg_i[24]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  67.488 153.128 67.512 153.212 ;
    END
  END hi_cfg_i[24]
  PIN hi_cfg_i[25]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  72.096 153.128 72.12 153.212 ;
    END
  END hi_cfg_i[25]
  PIN hi_cfg_i[26]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 64.992 0.084 65.016 ;
    END
  END hi_cfg_i[26]
  PIN hi_cfg_i[2]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  70.944 0 70.968 0.084 ;
    END
  END hi_cfg_i[2]
  PIN hi_cfg_i[3]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  71.04 0 71.064 0.084 ;
    END
  END hi_cfg_i[3]
  PIN hi_cfg_i[4]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 83.328 0.084 83.352 ;
    END
  END hi_cfg_i[4]
  PIN hi_cfg_i[5]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  62.496 153.128 62.52 153.212 ;
    END
  END hi_cfg_i[5]
  PIN hi_cfg_i[6]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  61.056 153.128 61.08 153.212 ;
    END
  END hi_cfg_i[6]
  PIN hi_cfg_i[7]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  62.208 153.128 62.232 153.212 ;
    END
  END hi_cfg_i[7]
  PIN hi_cfg_i[8]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  63.552 153.128 63.576 153.212 ;
    END
  END hi_cfg_i[8]
  PIN hi_cfg_i[9]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  64.704 153.128 64.728 153.212 ;
    END
  END hi_cfg_i[9]
  PIN hi_done_o
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  70.656 153.128 70.68 153.212 ;
    END
  END hi_done_o
  PIN hi_hold_i
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  65.088 153.128 65.112 153.212 ;
    END
  END hi_hold_i
  PIN hi_start_i
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  153.128 77.568 153.212 77.592 ;
    END
  END hi_start_i
  PIN idle_o
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 92.832 0.084 92.856 ;
    END
  END idle_o
  PIN in_meta_i[0]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 56.928 0.084 56.952 ;
    END
  END in_meta_i[0]
  PIN in_meta_i[10]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 54.336 0.084 54.36 ;
    END
  END in_meta_i[10]
  PIN in_meta_i[11]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 51.744 0.084 51.768 ;
    END
  END in_meta_i[11]
  PIN in_meta_i[12]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 56.256 0.084 56.28 ;
    END
  END in_meta_i[12]
  PIN in_meta_i[13]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 57.408 0.084 57.432 ;
    END
  END in_meta_i[13]
  PIN in_meta_i[14]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 50.4 0.084 50.424 ;
    END
  END in_meta_i[14]
  PIN in_meta_i[15]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 57.696 0.084 57.72 ;
    END
  END in_meta_i[15]
  PIN in_meta_i[16]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 50.688 0.084 50.712 ;
    END
  END in_meta_i[16]
  PIN in_meta_i[17]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 55.968 0.084 55.992 ;
    END
  END in_meta_i[17]
  PIN in_meta_i[1]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 52.8 0.084 52.824 ;
    END
  END in_meta_i[1]
  PIN in_meta_i[2]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 53.568 0.084 53.592 ;
    END
  END in_meta_i[2]
  PIN in_meta_i[3]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 58.464 0.084 58.488 ;
    END
  END in_meta_i[3]
  PIN in_meta_i[4]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 56.064 0.084 56.088 ;
    END
  END in_meta_i[4]
  PIN in_meta_i[5]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 51.552 0.084 51.576 ;
    END
  END in_meta_i[5]
  PIN in_meta_i[6]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 55.2 0.084 55.224 ;
    END
  END in_meta_i[6]
  PIN in_meta_i[7]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 52.608 0.084 52.632 ;
    END
  END in_meta_i[7]
  PIN in_meta_i[8]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 55.104 0.084 55.128 ;
    END
  END in_meta_i[8]
  PIN in_meta_i[9]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 54.048 0.084 54.072 ;
    END
  END in_meta_i[9]
  PIN in_ready_o
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.232 153.128 59.256 153.212 ;
    END
  END in_ready_o
  PIN in_step_i[0]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 112.128 0.084 112.152 ;
    END
  END in_step_i[0]
  PIN in_step_i[10]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 111.456 0.084 111.48 ;
    END
  END in_step_i[10]
  PIN in_step_i[11]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 116.064 0.084 116.088 ;
    END
  END in_step_i[11]
  PIN in_step_i[12]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 110.112 0.084 110.136 ;
    END
  END in_step_i[12]
  PIN in_step_i[13]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 110.88 0.084 110.904 ;
    END
  END in_step_i[13]
  PIN in_step_i[14]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 112.992 0.084 113.016 ;
    END
  END in_step_i[14]
  PIN in_step_i[15]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 112.32 0.084 112.344 ;
    END
  END in_step_i[15]
  PIN in_step_i[16]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 108.192 0.084 108.216 ;
    END
  END in_step_i[16]
  PIN in_step_i[17]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 108.384 0.084 108.408 ;
    END
  END in_step_i[17]
  PIN in_step_i[18]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 109.344 0.084 109.368 ;
    END
  END in_step_i[18]
  PIN in_step_i[19]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 109.056 0.084 109.08 ;
    END
  END in_step_i[19]
  PIN in_step_i[1]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 113.568 0.084 113.592 ;
    END
  END in_step_i[1]
  PIN in_step_i[20]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 109.248 0.084 109.272 ;
    END
  END in_step_i[20]
  PIN in_step_i[21]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 107.712 0.084 107.736 ;
    END
  END in_step_i[21]
  PIN in_step_i[22]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 108.48 0.084 108.504 ;
    END
  END in_step_i[22]
  PIN in_step_i[23]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 110.304 0.084 110.328 ;
    END
  END in_step_i[23]
  PIN in_step_i[24]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 101.856 0.084 101.88 ;
    END
  END in_step_i[24]
  PIN in_step_i[25]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 100.512 0.084 100.536 ;
    END
  END in_step_i[25]
  PIN in_step_i[26]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 101.28 0.084 101.304 ;
    END
  END in_step_i[26]
  PIN in_step_i[27]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 102.432 0.084 102.456 ;
    END
  END in_step_i[27]
  PIN in_step_i[28]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 103.392 0.084 103.416 ;
    END
  END in_step_i[28]
  PIN in_step_i[29]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 103.968 0.084 103.992 ;
    END
  END in_step_i[29]
  PIN in_step_i[2]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 114.432 0.084 114.456 ;
    END
  END in_step_i[2]
  PIN in_step_i[30]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 101.664 0.084 101.688 ;
    END
  END in_step_i[30]
  PIN in_step_i[31]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 102.624 0.084 102.648 ;
    END
  END in_step_i[31]
  PIN in_step_i[32]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 100.608 0.084 100.632 ;
    END
  END in_step_i[32]
  PIN in_step_i[33]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 103.296 0.084 103.32 ;
    END
  END in_step_i[33]
  PIN in_step_i[34]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 103.776 0.084 103.8 ;
    END
  END in_step_i[34]
  PIN in_step_i[35]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 103.008 0.084 103.032 ;
    END
  END in_step_i[35]
  PIN in_step_i[36]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 107.136 0.084 107.16 ;
    END
  END in_step_i[36]
  PIN in_step_i[37]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 104.352 0.084 104.376 ;
    END
  END in_step_i[37]
  PIN in_step_i[38]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 106.944 0.084 106.968 ;
    END
  END in_step_i[38]
  PIN in_step_i[39]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 105.984 0.084 106.008 ;
    END
  END in_step_i[39]
  PIN in_step_i[3]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 116.832 0.084 116.856 ;
    END
  END in_step_i[3]
  PIN in_step_i[40]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 106.368 0.084 106.392 ;
    END
  END in_step_i[40]
  PIN in_step_i[41]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 106.848 0.084 106.872 ;
    END
  END in_step_i[41]
  PIN in_step_i[42]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 105.408 0.084 105.432 ;
    END
  END in_step_i[42]
  PIN in_step_i[43]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 104.448 0.084 104.472 ;
    END
  END in_step_i[43]
  PIN in_step_i[44]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 106.464 0.084 106.488 ;
    END
  END in_step_i[44]
  PIN in_step_i[45]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 104.832 0.084 104.856 ;
    END
  END in_step_i[45]
  PIN in_step_i[46]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 105.216 0.084 105.24 ;
    END
  END in_step_i[46]
  PIN in_step_i[47]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 105.504 0.084 105.528 ;
    END
  END in_step_i[47]
  PIN in_step_i[4]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 117.984 0.084 118.008 ;
    END
  END in_step_i[4]
  PIN in_step_i[5]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 116.352 0.084 116.376 ;
    END
  END in_step_i[5]
  PIN in_step_i[6]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 116.928 0.084 116.952 ;
    END
  END in_step_i[6]
  PIN in_step_i[7]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 117.024 0.084 117.048 ;
    END
  END in_step_i[7]
  PIN in_step_i[8]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 114.528 0.084 114.552 ;
    END
  END in_step_i[8]
  PIN in_step_i[9]
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 113.952 0.084 113.976 ;
    END
  END in_step_i[9]
  PIN in_valid_i
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  58.848 153.128 58.872 153.212 ;
    END
  END in_valid_i
  PIN out_o[0]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.904 0 59.928 0.084 ;
    END
  END out_o[0]
  PIN out_o[10]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.96 0 60.984 0.084 ;
    END
  END out_o[10]
  PIN out_o[11]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.04 0 59.064 0.084 ;
    END
  END out_o[11]
  PIN out_o[12]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.768 0 60.792 0.084 ;
    END
  END out_o[12]
  PIN out_o[13]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.52 0 59.544 0.084 ;
    END
  END out_o[13]
  PIN out_o[14]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.328 0 59.352 0.084 ;
    END
  END out_o[14]
  PIN out_o[15]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.616 0 59.64 0.084 ;
    END
  END out_o[15]
  PIN out_o[16]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.712 0 59.736 0.084 ;
    END
  END out_o[16]
  PIN out_o[17]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.136 0 59.16 0.084 ;
    END
  END out_o[17]
  PIN out_o[18]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.808 0 59.832 0.084 ;
    END
  END out_o[18]
  PIN out_o[19]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  58.368 0 58.392 0.084 ;
    END
  END out_o[19]
  PIN out_o[1]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60 0 60.024 0.084 ;
    END
  END out_o[1]
  PIN out_o[20]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  58.272 0 58.296 0.084 ;
    END
  END out_o[20]
  PIN out_o[21]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.232 0 59.256 0.084 ;
    END
  END out_o[21]
  PIN out_o[22]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  58.656 0 58.68 0.084 ;
    END
  END out_o[22]
  PIN out_o[23]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  48 0 48.024 0.084 ;
    END
  END out_o[23]
  PIN out_o[24]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  46.848 0 46.872 0.084 ;
    END
  END out_o[24]
  PIN out_o[25]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  45.408 0 45.432 0.084 ;
    END
  END out_o[25]
  PIN out_o[26]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  45.216 0 45.24 0.084 ;
    END
  END out_o[26]
  PIN out_o[27]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  45.312 0 45.336 0.084 ;
    END
  END out_o[27]
  PIN out_o[28]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  45.12 0 45.144 0.084 ;
    END
  END out_o[28]
  PIN out_o[29]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  45.024 0 45.048 0.084 ;
    END
  END out_o[29]
  PIN out_o[2]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.192 0 60.216 0.084 ;
    END
  END out_o[2]
  PIN out_o[30]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  47.04 0 47.064 0.084 ;
    END
  END out_o[30]
  PIN out_o[31]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  46.944 0 46.968 0.084 ;
    END
  END out_o[31]
  PIN out_o[32]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  44.832 0 44.856 0.084 ;
    END
  END out_o[32]
  PIN out_o[33]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  44.16 0 44.184 0.084 ;
    END
  END out_o[33]
  PIN out_o[34]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  44.064 0 44.088 0.084 ;
    END
  END out_o[34]
  PIN out_o[35]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  43.872 0 43.896 0.084 ;
    END
  END out_o[35]
  PIN out_o[36]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  43.968 0 43.992 0.084 ;
    END
  END out_o[36]
  PIN out_o[37]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  44.928 0 44.952 0.084 ;
    END
  END out_o[37]
  PIN out_o[38]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  47.232 0 47.256 0.084 ;
    END
  END out_o[38]
  PIN out_o[39]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  48.48 0 48.504 0.084 ;
    END
  END out_o[39]
  PIN out_o[3]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.864 0 60.888 0.084 ;
    END
  END out_o[3]
  PIN out_o[40]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  50.688 0 50.712 0.084 ;
    END
  END out_o[40]
  PIN out_o[41]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  51.168 0 51.192 0.084 ;
    END
  END out_o[41]
  PIN out_o[42]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  51.456 0 51.48 0.084 ;
    END
  END out_o[42]
  PIN out_o[43]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  59.424 0 59.448 0.084 ;
    END
  END out_o[43]
  PIN out_o[4]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.096 0 60.12 0.084 ;
    END
  END out_o[4]
  PIN out_o[5]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.576 0 60.6 0.084 ;
    END
  END out_o[5]
  PIN out_o[6]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.288 0 60.312 0.084 ;
    END
  END out_o[6]
  PIN out_o[7]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.48 0 60.504 0.084 ;
    END
  END out_o[7]
  PIN out_o[8]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.384 0 60.408 0.084 ;
    END
  END out_o[8]
  PIN out_o[9]
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M5 ;
        RECT  60.672 0 60.696 0.084 ;
    END
  END out_o[9]
  PIN out_ready_i
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 84.768 0.084 84.792 ;
    END
  END out_ready_i
  PIN out_valid_o
    DIRECTION OUTPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 84.288 0.084 84.312 ;
    END
  END out_valid_o
  PIN rst_ni
    DIRECTION INPUT ;
    USE SIGNAL ;
    PORT
      LAYER M4 ;
        RECT  0 113.664 0.084 113.688 ;
    END
  END rst_ni
  PIN VDD
    DIRECTION INOUT ;
    USE POWER ;
    PORT
      LAYER M5 ;
        RECT  149.508 1.764 149.628 151.596 ;
        RECT  146.532 1.764 146.652 151.596 ;
        RECT  143.556 1.764 143.676 151.596 ;
        RECT  140.58 1.764 140.7 151.596 ;
        RECT  137.604 1.764 137.724 151.596 ;
        RECT  134.628 1.764 134.748 151.596 ;
        RECT  131.652 1.764 131.772 151.596 ;
        RECT  128.676 1.764 128.796 151.596 ;
        RECT  125.7 1.764 125.82 151.596 ;
        RECT  122.724 1.764 122.844 151.596 ;
        RECT  119.748 1.764 119.868 151.596 ;
        RECT  116.772 1.764 116.892 151.596 ;
        RECT  113.796 1.764 113.916 151.596 ;
        RECT  110.82 1.764 110.94 151.596 ;
        RECT  107.844 1.764 107.964 151.596 ;
        RECT  104.868 1.764 104.988 151.596 ;
        RECT  101.892 1.764 102.012 151.596 ;
        RECT  98.916 1.764 99.036 151.596 ;
        RECT  95.94 1.764 96.06 151.596 ;
        RECT  92.964 1.764 93.084 151.596 ;
        RECT  89.988 1.764 90.108 151.596 ;
        RECT  87.012 1.764 87.132 151.596 ;
        RECT  84.036 1.764 84.156 151.596 ;
        RECT  81.06 1.764 81.18 151.596 ;
        RECT  78.084 1.764 78.204 151.596 ;
        RECT  75.108 1.764 75.228 151.596 ;
        RECT  72.132 1.764 72.252 151.596 ;
        RECT  69.156 1.764 69.276 151.596 ;
        RECT  66.18 1.764 66.3 151.596 ;
        RECT  63.204 1.764 63.324 151.596 ;
        RECT  60.228 1.764 60.348 151.596 ;
        RECT  57.252 1.764 57.372 151.596 ;
        RECT  54.276 1.764 54.396 151.596 ;
        RECT  51.3 1.764 51.42 151.596 ;
        RECT  48.324 1.764 48.444 151.596 ;
        RECT  45.348 1.764 45.468 151.596 ;
        RECT  42.372 1.764 42.492 151.596 ;
        RECT  39.396 1.764 39.516 151.596 ;
        RECT  36.42 1.764 36.54 151.596 ;
        RECT  33.444 1.764 33.564 151.596 ;
        RECT  30.468 1.764 30.588 151.596 ;
        RECT  27.492 1.764 27.612 151.596 ;
        RECT  24.516 1.764 24.636 151.596 ;
        RECT  21.54 1.764 21.66 151.596 ;
        RECT  18.564 1.764 18.684 151.596 ;
        RECT  15.588 1.764 15.708 151.596 ;
        RECT  12.612 1.764 12.732 151.596 ;
        RECT  9.636 1.764 9.756 151.596 ;
        RECT  6.66 1.764 6.78 151.596 ;
        RECT  3.684 1.764 3.804 151.596 ;
        RECT  151.476 1.764 151.596 151.596 ;
        RECT  1.656 1.764 1.776 151.596 ;
    END
  END VDD
  PIN VSS
    DIRECTION INOUT ;
    USE GROUND ;
    PORT
      LAYER M5 ;
        RECT  149.316 1.764 149.436 151.596 ;
        RECT  146.34 1.764 146.46 151.596 ;
        RECT  143.364 1.764 143.484 151.596 ;
        RECT  140.388 1.764 140.508 151.596 ;
        RECT  137.412 1.764 137.532 151.596 ;
        RECT  134.436 1.764 134.556 151.596 ;
        RECT  131.46 1.764 131.58 151.596 ;
        RECT  128.484 1.764 128.604 151.596 ;
        RECT  125.508 1.764 125.628 151.596 ;
        RECT  122.532 1.764 122.652 151.596 ;
        RECT  119.556 1.764 119.676 151.596 ;
        RECT  116.58 1.764 116.7 151.596 ;
        RECT  113.604 1.764 113.724 151.596 ;
        RECT  110.628 1.764 110.748 151.596 ;
        RECT  107.652 1.764 107.772 151.596 ;
        RECT  104.676 1.764 104.796 151.596 ;
        RECT  101.7 1.764 101.82 151.596 ;
        RECT  98.724 1.764 98.844 151.596 ;
        RECT  95.748 1.764 95.868 151.596 ;
        RECT  92.772 1.764 92.892 151.596 ;
        RECT  89.796 1.764 89.916 151.596 ;
        RECT  86.82 1.764 86.94 151.596 ;
        RECT  83.844 1.764 83.964 151.596 ;
        RECT  80.868 1.764 80.988 151.596 ;
        RECT  77.892 1.764 78.012 151.596 ;
        RECT  74.916 1.764 75.036 151.596 ;
        RECT  71.94 1.764 72.06 151.596 ;
        RECT  68.964 1.764 69.084 151.596 ;
        RECT  65.988 1.764 66.108 151.596 ;
        RECT  63.012 1.764 63.132 151.596 ;
        RECT  60.036 1.764 60.156 151.596 ;
        RECT  57.06 1.764 57.18 151.596 ;
        RECT  54.084 1.764 54.204 151.596 ;
        RECT  51.108 1.764 51.228 151.596 ;
        RECT  48.132 1.764 48.252 151.596 ;
        RECT  45.156 1.764 45.276 151.596 ;
        RECT  42.18 1.764 42.3 151.596 ;
        RECT  39.204 1.764 39.324 151.596 ;
        RECT  36.228 1.764 36.348 151.596 ;
        RECT  33.252 1.764 33.372 151.596 ;
        RECT  30.276 1.764 30.396 151.596 ;
        RECT  27.3 1.764 27.42 151.596 ;
        RECT  24.324 1.764 24.444 151.596 ;
        RECT  21.348 1.764 21.468 151.596 ;
        RECT  18.372 1.764 18.492 151.596 ;
        RECT  15.396 1.764 15.516 151.596 ;
        RECT  12.42 1.764 12.54 151.596 ;
        RECT  9.444 1.764 9.564 151.596 ;
        RECT  6.468 1.764 6.588 151.596 ;
        RECT  3.492 1.764 3.612 151.596 ;
        RECT  151.284 1.956 151.404 151.404 ;
        RECT  1.848 1.956 1.968 151.404 ;
    END
  END VSS
  OBS
    LAYER RVTN ;
     RECT  0 0 153.212 153.212 ;
    LAYER RVTP ;
     RECT  0 0 153.212 153.212 ;
    LAYER M1 ;
     RECT  0 0 153.212 153.212 ;
    LAYER M2 ;
     RECT  0 0 153.212 153.212 ;
    LAYER M3 ;
     RECT  0 0 153.212 153.212 ;
    LAYER M4 ;
     RECT  0 0 153.212 153.212 ;
    LAYER M5 ;
     RECT  0 0 153.212 153.212 ;
  END
END alc_siso
END LIBRARY

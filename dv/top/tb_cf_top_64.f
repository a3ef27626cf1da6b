+define+CF_TB_SETS_64
-f ${CF_ROOT}/dv/top/tb_cf_top.f

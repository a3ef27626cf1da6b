+define+CF_TB_SETS_FULL
-f ${CF_ROOT}/dv/top/tb_cf_top.f

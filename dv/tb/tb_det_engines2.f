+define+DSG_DET_ENGINES=2
-F tb_det.f

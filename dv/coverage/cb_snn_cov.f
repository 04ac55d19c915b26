-f rtl/cb_snn.f
-f rtl/cb_snn_sva.f

# =============================================================================
# ref_libs.sh : slow-corner libraries of the equivalence references
# =============================================================================
# Sourced by the equivalence scripts, sets the array libs to --lib options.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for lib in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz fakeram7_256x256.lib fakeregfile_64x64.lib \
  fakeregfile_128x64.lib; do
  libs+=(--lib "$lib_dir/$lib")
done

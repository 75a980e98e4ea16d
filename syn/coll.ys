# Collar of a 1,024 x 64 memory with 2R2C on ASAP7 (RVT, slow corner), RAM array black-boxed
! mkdir -p /tmp/fr_asap7 && for lib in AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120; do zcat $FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_$lib.lib.gz > /tmp/fr_asap7/$lib.lib; done && cp $FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib /tmp/fr_asap7/SEQ_RVT_SS_nldm_220123.lib

read_verilog -sv -I rtl/include rtl/wrap/fr_cg.v rtl/wrap/fr_ram.v rtl/mem/fr_coll_therm.v rtl/mem/fr_coll_skip.v rtl/mem/fr_coll.v
read_verilog -sv -lib rtl/wrap/fr_ram_array.v
chparam -set ROWS 256 -set ROW_BITS 8 -set COL_BITS 2 -set WIDTH 64 -set PCOL_BITS 7 -set LATENCY 1 fr_coll
synth -flatten -top fr_coll

dfflibmap -liberty /tmp/fr_asap7/SEQ_RVT_SS_nldm_220123.lib -dont_use *ICG* -dont_use *SDF*
abc -liberty /tmp/fr_asap7/SEQ_RVT_SS_nldm_220123.lib -liberty /tmp/fr_asap7/AO_RVT_SS_nldm_211120.lib -liberty /tmp/fr_asap7/OA_RVT_SS_nldm_211120.lib -liberty /tmp/fr_asap7/INVBUF_RVT_SS_nldm_220122.lib -liberty /tmp/fr_asap7/SIMPLE_RVT_SS_nldm_211120.lib -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use *ICG* -dont_use *SDF*
setattr -mod -unset keep_hierarchy *
flatten
delete t:fr_ram_array
opt_clean -purge
stat -liberty /tmp/fr_asap7/SEQ_RVT_SS_nldm_220123.lib -liberty /tmp/fr_asap7/AO_RVT_SS_nldm_211120.lib -liberty /tmp/fr_asap7/OA_RVT_SS_nldm_211120.lib -liberty /tmp/fr_asap7/INVBUF_RVT_SS_nldm_220122.lib -liberty /tmp/fr_asap7/SIMPLE_RVT_SS_nldm_211120.lib

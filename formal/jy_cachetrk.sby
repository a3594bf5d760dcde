[tasks]
trackers2 prove
rules prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
trackers2: read_slang -D SYNTHESIS -D FORMAL -I . -G Trackers=2 -G CacheRules=0 --top jy_cachetrk_formal jy_pkg.sv jy_ram_pkg.sv jy_ram_1r1w.sv jy_fifo.sv jy_snoop_table.sv jy_cachetrk_pkg.sv jy_cachetrk_entries.sv jy_cachetrk_cmp.sv jy_cachetrk_snoop.sv jy_cachetrk.sv jy_cachetrk_props.sv jy_cachetrk_formal.sv
rules: read_slang -D SYNTHESIS -D FORMAL -I . -G Trackers=2 -G CacheRules=1 --top jy_cachetrk_formal jy_pkg.sv jy_ram_pkg.sv jy_ram_1r1w.sv jy_fifo.sv jy_snoop_table.sv jy_cachetrk_pkg.sv jy_cachetrk_entries.sv jy_cachetrk_cmp.sv jy_cachetrk_snoop.sv jy_cachetrk.sv jy_cachetrk_props.sv jy_cachetrk_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -I . -G Trackers=2 -G CacheRules=1 --top jy_cachetrk_formal jy_pkg.sv jy_ram_pkg.sv jy_ram_1r1w.sv jy_fifo.sv jy_snoop_table.sv jy_cachetrk_pkg.sv jy_cachetrk_entries.sv jy_cachetrk_cmp.sv jy_cachetrk_snoop.sv jy_cachetrk.sv jy_cachetrk_props.sv jy_cachetrk_formal.sv
prep -top jy_cachetrk_formal

[files]
../rtl/common/jy_assert.svh
../rtl/pkg/jy_pkg.sv
../rtl/common/jy_ram_pkg.sv
../rtl/common/jy_ram_1r1w.sv
../rtl/common/jy_fifo.sv
../rtl/track/jy_snoop_table.sv
../rtl/track/jy_cachetrk_pick.svh
../rtl/track/jy_cachetrk_pkg.sv
../rtl/track/jy_cachetrk_entries.sv
../rtl/track/jy_cachetrk_cmp.sv
../rtl/track/jy_cachetrk_snoop.sv
../rtl/track/jy_cachetrk.sv
jy_cachetrk_props.sv
jy_cachetrk_formal.sv

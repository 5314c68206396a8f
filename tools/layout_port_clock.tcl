# Router hook ahead of the floorplan

# Keep the source latency of the virtual port clock at the arrival of the
# clock at the registers, from here to the final report. The setting is kept
# in the database, so later stages inherit it.
align_virtual_clocks -follow

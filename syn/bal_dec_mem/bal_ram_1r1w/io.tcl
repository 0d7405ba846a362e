# Decision RAM bank pin constraints

# Put every pin on the left edge
# The parent places the banks in facing pairs across a pin channel, so no
# other edge of a bank needs a channel.
set_io_pin_constraint -direction input -region left:*
set_io_pin_constraint -direction output -region left:*

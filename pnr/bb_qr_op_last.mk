# The detailed routes of the idle rows' delay lines took up to 3 ps of hold
# back from the repair on global routes, so both repairs keep 10 ps in hand.
# Nearly every bit of these lines needs a hold buffer, so the budget is the
# largest the repair takes.
export HOLD_SLACK_MARGIN   = 10
export HOLD_BUFFER_PERCENT = 100

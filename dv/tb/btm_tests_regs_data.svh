localparam bit [11:0] TimestampHiAddr = 12'h04c;
localparam bit [11:0] TestPeriodAddr = 12'h208;
localparam bit [11:0] UnmappedAddr = 12'h3f0;
localparam int unsigned WindowMax = 131071;
localparam int unsigned StatusTransition = 1;
localparam int unsigned StatusBank0Protected = 5;
localparam int unsigned StatusRefusedTransition = 19;
// a record of the stopped generation may still leave while the fifo empties, which with a ready
// sink takes a few beats
localparam longint unsigned StopDrainCycles = 4000;
bit stop_watch = 0;
bit stop_generation;
longint unsigned stop_cycle;
int unsigned stop_tail_records = 0;
int unsigned stop_late_records = 0;
function automatic void stop_record(input btm_record record);
  if (!stop_watch || record.generation != stop_generation) return;
  if (cycle <= stop_cycle + StopDrainCycles) begin
    stop_tail_records++;
    return;
  end
  stop_late_records++;
  if (stop_late_records <= 4)
    fail($sformatf("%s of the stopped run leaves %0d cycles after the stop", record.describe(),
                   cycle - stop_cycle));
  else errors++;
endfunction

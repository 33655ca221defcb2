module thb_lane_phy_checker
  import thb_lane_pkg::*;
  import thb_lane_env_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input logic              clk,
    input logic              rst_n,
    input thb_lane_phy_req_t req,
    input thb_lane_phy_rsp_t rsp,
    input int                ack_wdog,
    input int                check_wdog
);

  int drive_age;
  int sample_age;
  int check_age;

  a_drive_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req.drive_req && !rsp.drive_ack |=> req.drive_req && $stable(
      req.drive_data
  ) || drive_age == ack_wdog + 1)
  else fail($sformatf("phy %0d: drive request dropped or changed before its acknowledge", CHANNEL));

  a_drive_fall :
  assert property (@(posedge clk) disable iff (!rst_n) req.drive_req && rsp.drive_ack |=> !req.drive_req)
  else fail($sformatf("phy %0d: drive request held after its acknowledge", CHANNEL));

  a_sample_fall :
  assert property (@(posedge clk) disable iff (!rst_n) req.sample_req && rsp.sample_ack |=> !req.sample_req)
  else fail($sformatf("phy %0d: sample request held after its acknowledge", CHANNEL));

  a_check_fall :
  assert property (@(posedge clk) disable iff (!rst_n) req.check_req && rsp.check_ack |=> !req.check_req)
  else fail($sformatf("phy %0d: check request held after its acknowledge", CHANNEL));

  a_check_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req.check_req && $past(
      req.check_req
  ) |-> $stable(
      req.check_count
  ) && $stable(
      req.check_write
  ))
  else fail($sformatf("phy %0d: check settings changed under a request", CHANNEL));

  a_remap_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      req.remap
  ) |-> !(req.drive_req || req.sample_req || req.check_req) && !$past(
      req.drive_req || req.sample_req || req.check_req
  ))
  else fail($sformatf("phy %0d: remap changed under a request", CHANNEL));

  a_drive_en :
  assert property (@(posedge clk) disable iff (!rst_n) req.drive_req |-> req.drive_en)
  else fail($sformatf("phy %0d: drive request without drive_en", CHANNEL));

  // a request dropped without acknowledge must have run its whole watchdog
  always @(posedge clk) begin
    if (!rst_n) begin
      drive_age  <= 0;
      sample_age <= 0;
      check_age  <= 0;
    end else begin
      drive_age  <= (req.drive_req && !rsp.drive_ack) ? drive_age + 1 : 0;
      sample_age <= (req.sample_req && !rsp.sample_ack) ? sample_age + 1 : 0;
      check_age  <= (req.check_req && !rsp.check_ack) ? check_age + 1 : 0;
      if (!req.sample_req && sample_age != 0 && sample_age != ack_wdog + 1)
        fail($sformatf("phy %0d: sample request dropped after %0d cycles", CHANNEL, sample_age));
      if (!req.drive_req && drive_age != 0 && drive_age != ack_wdog + 1)
        fail($sformatf("phy %0d: drive request dropped after %0d cycles", CHANNEL, drive_age));
      if (!req.check_req && check_age != 0 && check_age != check_wdog + 1)
        fail($sformatf("phy %0d: check request dropped after %0d cycles", CHANNEL, check_age));
    end
  end

endmodule

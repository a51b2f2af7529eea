// Four-stage reciprocal square root for the recursion: table seed and one Newton step.
module pyr_comb_rls_rsqrt #(
    parameter  int unsigned IN_W = 34,
    localparam int unsigned KW   = 5,
    localparam int unsigned UW   = 18,
    localparam int unsigned YW   = 17
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    input  logic [IN_W-1:0] in_x,       // nonzero
    output logic [  UW-1:0] norm_u_s1,  // x / 4^k, Q2.16
    output logic [  KW-1:0] norm_k_s1,
    output logic            out_valid,
    output logic [  YW-1:0] out_y,      // rsqrt(x / 4^k), Q0.17
    output logic [  KW-1:0] out_k
);

  localparam int unsigned LeadW = $clog2(IN_W);

  // SEED TABLE
  // Index is the exponent parity and the eight bits after the leading one. Each
  // entry holds y0 (Q0.18), with equal and opposite relative error at both ends
  // of its interval, and y0^3 (Q0.18). The arms come from gen_rsqrt_table.py in
  // the unit's test folder.
  function automatic logic [35:0] seed_lookup(input logic [8:0] index);
    case (index)
      9'd0: seed_lookup = {18'd261888, 18'd261377};
      9'd1: seed_lookup = {18'd261379, 18'd259856};
      9'd2: seed_lookup = {18'd260873, 18'd258349};
      9'd3: seed_lookup = {18'd260370, 18'd256858};
      9'd4: seed_lookup = {18'd259870, 18'd255381};
      9'd5: seed_lookup = {18'd259373, 18'd253919};
      9'd6: seed_lookup = {18'd258878, 18'd252468};
      9'd7: seed_lookup = {18'd258386, 18'd251031};
      9'd8: seed_lookup = {18'd257898, 18'd249611};
      9'd9: seed_lookup = {18'd257411, 18'd248200};
      9'd10: seed_lookup = {18'd256928, 18'd246805};
      9'd11: seed_lookup = {18'd256447, 18'd245422};
      9'd12: seed_lookup = {18'd255969, 18'd244052};
      9'd13: seed_lookup = {18'd255494, 18'd242696};
      9'd14: seed_lookup = {18'd255021, 18'd241350};
      9'd15: seed_lookup = {18'd254551, 18'd240018};
      9'd16: seed_lookup = {18'd254084, 18'd238700};
      9'd17: seed_lookup = {18'd253619, 18'd237392};
      9'd18: seed_lookup = {18'd253156, 18'd236094};
      9'd19: seed_lookup = {18'd252697, 18'd234812};
      9'd20: seed_lookup = {18'd252239, 18'd233538};
      9'd21: seed_lookup = {18'd251784, 18'd232276};
      9'd22: seed_lookup = {18'd251332, 18'd231027};
      9'd23: seed_lookup = {18'd250882, 18'd229789};
      9'd24: seed_lookup = {18'd250434, 18'd228560};
      9'd25: seed_lookup = {18'd249989, 18'd227344};
      9'd26: seed_lookup = {18'd249546, 18'd226137};
      9'd27: seed_lookup = {18'd249106, 18'd224943};
      9'd28: seed_lookup = {18'd248667, 18'd223756};
      9'd29: seed_lookup = {18'd248232, 18'd222584};
      9'd30: seed_lookup = {18'd247798, 18'd221418};
      9'd31: seed_lookup = {18'd247367, 18'd220265};
      9'd32: seed_lookup = {18'd246938, 18'd219121};
      9'd33: seed_lookup = {18'd246511, 18'd217986};
      9'd34: seed_lookup = {18'd246086, 18'd216861};
      9'd35: seed_lookup = {18'd245664, 18'd215747};
      9'd36: seed_lookup = {18'd245243, 18'd214640};
      9'd37: seed_lookup = {18'd244825, 18'd213544};
      9'd38: seed_lookup = {18'd244409, 18'd212457};
      9'd39: seed_lookup = {18'd243995, 18'd211380};
      9'd40: seed_lookup = {18'd243583, 18'd210311};
      9'd41: seed_lookup = {18'd243174, 18'd209253};
      9'd42: seed_lookup = {18'd242766, 18'd208201};
      9'd43: seed_lookup = {18'd242360, 18'd207159};
      9'd44: seed_lookup = {18'd241957, 18'd206127};
      9'd45: seed_lookup = {18'd241555, 18'd205101};
      9'd46: seed_lookup = {18'd241156, 18'd204087};
      9'd47: seed_lookup = {18'd240758, 18'd203078};
      9'd48: seed_lookup = {18'd240362, 18'd202077};
      9'd49: seed_lookup = {18'd239969, 18'd201088};
      9'd50: seed_lookup = {18'd239577, 18'd200104};
      9'd51: seed_lookup = {18'd239187, 18'd199128};
      9'd52: seed_lookup = {18'd238799, 18'd198161};
      9'd53: seed_lookup = {18'd238413, 18'd197201};
      9'd54: seed_lookup = {18'd238029, 18'd196250};
      9'd55: seed_lookup = {18'd237646, 18'd195304};
      9'd56: seed_lookup = {18'd237266, 18'd194369};
      9'd57: seed_lookup = {18'd236887, 18'd193439};
      9'd58: seed_lookup = {18'd236510, 18'd192517};
      9'd59: seed_lookup = {18'd236135, 18'd191603};
      9'd60: seed_lookup = {18'd235762, 18'd190696};
      9'd61: seed_lookup = {18'd235390, 18'd189795};
      9'd62: seed_lookup = {18'd235020, 18'd188901};
      9'd63: seed_lookup = {18'd234652, 18'd188015};
      9'd64: seed_lookup = {18'd234286, 18'd187137};
      9'd65: seed_lookup = {18'd233921, 18'd186264};
      9'd66: seed_lookup = {18'd233558, 18'd185398};
      9'd67: seed_lookup = {18'd233197, 18'd184539};
      9'd68: seed_lookup = {18'd232837, 18'd183686};
      9'd69: seed_lookup = {18'd232479, 18'd182840};
      9'd70: seed_lookup = {18'd232123, 18'd182001};
      9'd71: seed_lookup = {18'd231768, 18'd181168};
      9'd72: seed_lookup = {18'd231415, 18'd180341};
      9'd73: seed_lookup = {18'd231064, 18'd179522};
      9'd74: seed_lookup = {18'd230714, 18'd178707};
      9'd75: seed_lookup = {18'd230366, 18'd177900};
      9'd76: seed_lookup = {18'd230019, 18'd177097};
      9'd77: seed_lookup = {18'd229674, 18'd176301};
      9'd78: seed_lookup = {18'd229331, 18'd175513};
      9'd79: seed_lookup = {18'd228989, 18'd174729};
      9'd80: seed_lookup = {18'd228648, 18'd173949};
      9'd81: seed_lookup = {18'd228309, 18'd173177};
      9'd82: seed_lookup = {18'd227972, 18'd172411};
      9'd83: seed_lookup = {18'd227636, 18'd171650};
      9'd84: seed_lookup = {18'd227301, 18'd170893};
      9'd85: seed_lookup = {18'd226968, 18'd170143};
      9'd86: seed_lookup = {18'd226636, 18'd169397};
      9'd87: seed_lookup = {18'd226306, 18'd168659};
      9'd88: seed_lookup = {18'd225978, 18'd167926};
      9'd89: seed_lookup = {18'd225650, 18'd167196};
      9'd90: seed_lookup = {18'd225324, 18'd166473};
      9'd91: seed_lookup = {18'd225000, 18'd165755};
      9'd92: seed_lookup = {18'd224677, 18'd165043};
      9'd93: seed_lookup = {18'd224355, 18'd164334};
      9'd94: seed_lookup = {18'd224035, 18'd163632};
      9'd95: seed_lookup = {18'd223716, 18'd162934};
      9'd96: seed_lookup = {18'd223399, 18'd162242};
      9'd97: seed_lookup = {18'd223082, 18'd161553};
      9'd98: seed_lookup = {18'd222768, 18'd160871};
      9'd99: seed_lookup = {18'd222454, 18'd160192};
      9'd100: seed_lookup = {18'd222142, 18'd159519};
      9'd101: seed_lookup = {18'd221831, 18'd158850};
      9'd102: seed_lookup = {18'd221521, 18'd158185};
      9'd103: seed_lookup = {18'd221213, 18'd157526};
      9'd104: seed_lookup = {18'd220906, 18'd156871};
      9'd105: seed_lookup = {18'd220600, 18'd156220};
      9'd106: seed_lookup = {18'd220296, 18'd155575};
      9'd107: seed_lookup = {18'd219992, 18'd154932};
      9'd108: seed_lookup = {18'd219690, 18'd154295};
      9'd109: seed_lookup = {18'd219390, 18'd153663};
      9'd110: seed_lookup = {18'd219090, 18'd153034};
      9'd111: seed_lookup = {18'd218792, 18'd152410};
      9'd112: seed_lookup = {18'd218495, 18'd151791};
      9'd113: seed_lookup = {18'd218199, 18'd151174};
      9'd114: seed_lookup = {18'd217904, 18'd150562};
      9'd115: seed_lookup = {18'd217611, 18'd149956};
      9'd116: seed_lookup = {18'd217319, 18'd149353};
      9'd117: seed_lookup = {18'd217027, 18'd148752};
      9'd118: seed_lookup = {18'd216738, 18'd148158};
      9'd119: seed_lookup = {18'd216449, 18'd147566};
      9'd120: seed_lookup = {18'd216161, 18'd146978};
      9'd121: seed_lookup = {18'd215875, 18'd146395};
      9'd122: seed_lookup = {18'd215589, 18'd145814};
      9'd123: seed_lookup = {18'd215305, 18'd145239};
      9'd124: seed_lookup = {18'd215022, 18'd144667};
      9'd125: seed_lookup = {18'd214740, 18'd144098};
      9'd126: seed_lookup = {18'd214459, 18'd143533};
      9'd127: seed_lookup = {18'd214179, 18'd142972};
      9'd128: seed_lookup = {18'd213901, 18'd142416};
      9'd129: seed_lookup = {18'd213623, 18'd141861};
      9'd130: seed_lookup = {18'd213346, 18'd141310};
      9'd131: seed_lookup = {18'd213071, 18'd140765};
      9'd132: seed_lookup = {18'd212797, 18'd140222};
      9'd133: seed_lookup = {18'd212523, 18'd139681};
      9'd134: seed_lookup = {18'd212251, 18'd139146};
      9'd135: seed_lookup = {18'd211980, 18'd138613};
      9'd136: seed_lookup = {18'd211709, 18'd138082};
      9'd137: seed_lookup = {18'd211440, 18'd137557};
      9'd138: seed_lookup = {18'd211172, 18'd137034};
      9'd139: seed_lookup = {18'd210905, 18'd136515};
      9'd140: seed_lookup = {18'd210639, 18'd135999};
      9'd141: seed_lookup = {18'd210374, 18'd135487};
      9'd142: seed_lookup = {18'd210110, 18'd134977};
      9'd143: seed_lookup = {18'd209846, 18'd134469};
      9'd144: seed_lookup = {18'd209584, 18'd133966};
      9'd145: seed_lookup = {18'd209323, 18'd133466};
      9'd146: seed_lookup = {18'd209063, 18'd132969};
      9'd147: seed_lookup = {18'd208804, 18'd132476};
      9'd148: seed_lookup = {18'd208545, 18'd131983};
      9'd149: seed_lookup = {18'd208288, 18'd131496};
      9'd150: seed_lookup = {18'd208032, 18'd131012};
      9'd151: seed_lookup = {18'd207776, 18'd130529};
      9'd152: seed_lookup = {18'd207522, 18'd130051};
      9'd153: seed_lookup = {18'd207268, 18'd129574};
      9'd154: seed_lookup = {18'd207016, 18'd129102};
      9'd155: seed_lookup = {18'd206764, 18'd128631};
      9'd156: seed_lookup = {18'd206513, 18'd128163};
      9'd157: seed_lookup = {18'd206263, 18'd127698};
      9'd158: seed_lookup = {18'd206014, 18'd127236};
      9'd159: seed_lookup = {18'd205766, 18'd126777};
      9'd160: seed_lookup = {18'd205519, 18'd126321};
      9'd161: seed_lookup = {18'd205273, 18'd125868};
      9'd162: seed_lookup = {18'd205028, 18'd125418};
      9'd163: seed_lookup = {18'd204783, 18'd124969};
      9'd164: seed_lookup = {18'd204539, 18'd124523};
      9'd165: seed_lookup = {18'd204297, 18'd124081};
      9'd166: seed_lookup = {18'd204055, 18'd123641};
      9'd167: seed_lookup = {18'd203814, 18'd123203};
      9'd168: seed_lookup = {18'd203573, 18'd122767};
      9'd169: seed_lookup = {18'd203334, 18'd122335};
      9'd170: seed_lookup = {18'd203096, 18'd121906};
      9'd171: seed_lookup = {18'd202858, 18'd121478};
      9'd172: seed_lookup = {18'd202621, 18'd121052};
      9'd173: seed_lookup = {18'd202385, 18'd120630};
      9'd174: seed_lookup = {18'd202150, 18'd120210};
      9'd175: seed_lookup = {18'd201915, 18'd119791};
      9'd176: seed_lookup = {18'd201682, 18'd119377};
      9'd177: seed_lookup = {18'd201449, 18'd118964};
      9'd178: seed_lookup = {18'd201217, 18'd118553};
      9'd179: seed_lookup = {18'd200986, 18'd118146};
      9'd180: seed_lookup = {18'd200756, 18'd117740};
      9'd181: seed_lookup = {18'd200526, 18'd117336};
      9'd182: seed_lookup = {18'd200297, 18'd116935};
      9'd183: seed_lookup = {18'd200069, 18'd116536};
      9'd184: seed_lookup = {18'd199842, 18'd116140};
      9'd185: seed_lookup = {18'd199616, 18'd115746};
      9'd186: seed_lookup = {18'd199390, 18'd115353};
      9'd187: seed_lookup = {18'd199165, 18'd114963};
      9'd188: seed_lookup = {18'd198941, 18'd114576};
      9'd189: seed_lookup = {18'd198718, 18'd114191};
      9'd190: seed_lookup = {18'd198495, 18'd113807};
      9'd191: seed_lookup = {18'd198273, 18'd113426};
      9'd192: seed_lookup = {18'd198052, 18'd113047};
      9'd193: seed_lookup = {18'd197831, 18'd112669};
      9'd194: seed_lookup = {18'd197612, 18'd112295};
      9'd195: seed_lookup = {18'd197393, 18'd111922};
      9'd196: seed_lookup = {18'd197174, 18'd111550};
      9'd197: seed_lookup = {18'd196957, 18'd111182};
      9'd198: seed_lookup = {18'd196740, 18'd110815};
      9'd199: seed_lookup = {18'd196524, 18'd110450};
      9'd200: seed_lookup = {18'd196309, 18'd110088};
      9'd201: seed_lookup = {18'd196094, 18'd109727};
      9'd202: seed_lookup = {18'd195880, 18'd109368};
      9'd203: seed_lookup = {18'd195667, 18'd109012};
      9'd204: seed_lookup = {18'd195454, 18'd108656};
      9'd205: seed_lookup = {18'd195242, 18'd108303};
      9'd206: seed_lookup = {18'd195031, 18'd107952};
      9'd207: seed_lookup = {18'd194821, 18'd107604};
      9'd208: seed_lookup = {18'd194611, 18'd107256};
      9'd209: seed_lookup = {18'd194402, 18'd106911};
      9'd210: seed_lookup = {18'd194193, 18'd106567};
      9'd211: seed_lookup = {18'd193985, 18'd106224};
      9'd212: seed_lookup = {18'd193778, 18'd105885};
      9'd213: seed_lookup = {18'd193572, 18'd105547};
      9'd214: seed_lookup = {18'd193366, 18'd105211};
      9'd215: seed_lookup = {18'd193161, 18'd104877};
      9'd216: seed_lookup = {18'd192956, 18'd104543};
      9'd217: seed_lookup = {18'd192752, 18'd104212};
      9'd218: seed_lookup = {18'd192549, 18'd103883};
      9'd219: seed_lookup = {18'd192347, 18'd103556};
      9'd220: seed_lookup = {18'd192145, 18'd103230};
      9'd221: seed_lookup = {18'd191943, 18'd102905};
      9'd222: seed_lookup = {18'd191743, 18'd102584};
      9'd223: seed_lookup = {18'd191543, 18'd102263};
      9'd224: seed_lookup = {18'd191343, 18'd101943};
      9'd225: seed_lookup = {18'd191145, 18'd101627};
      9'd226: seed_lookup = {18'd190946, 18'd101310};
      9'd227: seed_lookup = {18'd190749, 18'd100997};
      9'd228: seed_lookup = {18'd190552, 18'd100684};
      9'd229: seed_lookup = {18'd190355, 18'd100372};
      9'd230: seed_lookup = {18'd190160, 18'd100064};
      9'd231: seed_lookup = {18'd189965, 18'd99756};
      9'd232: seed_lookup = {18'd189770, 18'd99450};
      9'd233: seed_lookup = {18'd189576, 18'd99145};
      9'd234: seed_lookup = {18'd189383, 18'd98842};
      9'd235: seed_lookup = {18'd189190, 18'd98540};
      9'd236: seed_lookup = {18'd188998, 18'd98241};
      9'd237: seed_lookup = {18'd188806, 18'd97942};
      9'd238: seed_lookup = {18'd188615, 18'd97645};
      9'd239: seed_lookup = {18'd188425, 18'd97350};
      9'd240: seed_lookup = {18'd188235, 18'd97056};
      9'd241: seed_lookup = {18'd188046, 18'd96764};
      9'd242: seed_lookup = {18'd187857, 18'd96472};
      9'd243: seed_lookup = {18'd187669, 18'd96183};
      9'd244: seed_lookup = {18'd187481, 18'd95894};
      9'd245: seed_lookup = {18'd187294, 18'd95607};
      9'd246: seed_lookup = {18'd187108, 18'd95323};
      9'd247: seed_lookup = {18'd186922, 18'd95039};
      9'd248: seed_lookup = {18'd186737, 18'd94757};
      9'd249: seed_lookup = {18'd186552, 18'd94476};
      9'd250: seed_lookup = {18'd186368, 18'd94196};
      9'd251: seed_lookup = {18'd186184, 18'd93918};
      9'd252: seed_lookup = {18'd186001, 18'd93641};
      9'd253: seed_lookup = {18'd185818, 18'd93365};
      9'd254: seed_lookup = {18'd185636, 18'd93091};
      9'd255: seed_lookup = {18'd185454, 18'd92817};
      9'd256: seed_lookup = {18'd185183, 18'd92411};
      9'd257: seed_lookup = {18'd184823, 18'd91873};
      9'd258: seed_lookup = {18'd184465, 18'd91340};
      9'd259: seed_lookup = {18'd184110, 18'd90814};
      9'd260: seed_lookup = {18'd183756, 18'd90291};
      9'd261: seed_lookup = {18'd183404, 18'd89773};
      9'd262: seed_lookup = {18'd183055, 18'd89262};
      9'd263: seed_lookup = {18'd182707, 18'd88754};
      9'd264: seed_lookup = {18'd182361, 18'd88250};
      9'd265: seed_lookup = {18'd182017, 18'd87752};
      9'd266: seed_lookup = {18'd181676, 18'd87260};
      9'd267: seed_lookup = {18'd181336, 18'd86771};
      9'd268: seed_lookup = {18'd180998, 18'd86286};
      9'd269: seed_lookup = {18'd180662, 18'd85807};
      9'd270: seed_lookup = {18'd180327, 18'd85330};
      9'd271: seed_lookup = {18'd179995, 18'd84860};
      9'd272: seed_lookup = {18'd179664, 18'd84392};
      9'd273: seed_lookup = {18'd179336, 18'd83931};
      9'd274: seed_lookup = {18'd179009, 18'd83473};
      9'd275: seed_lookup = {18'd178683, 18'd83018};
      9'd276: seed_lookup = {18'd178360, 18'd82568};
      9'd277: seed_lookup = {18'd178038, 18'd82122};
      9'd278: seed_lookup = {18'd177718, 18'd81680};
      9'd279: seed_lookup = {18'd177400, 18'd81242};
      9'd280: seed_lookup = {18'd177084, 18'd80809};
      9'd281: seed_lookup = {18'd176769, 18'd80378};
      9'd282: seed_lookup = {18'd176456, 18'd79952};
      9'd283: seed_lookup = {18'd176144, 18'd79529};
      9'd284: seed_lookup = {18'd175834, 18'd79110};
      9'd285: seed_lookup = {18'd175526, 18'd78695};
      9'd286: seed_lookup = {18'd175220, 18'd78284};
      9'd287: seed_lookup = {18'd174915, 18'd77876};
      9'd288: seed_lookup = {18'd174611, 18'd77470};
      9'd289: seed_lookup = {18'd174309, 18'd77069};
      9'd290: seed_lookup = {18'd174009, 18'd76672};
      9'd291: seed_lookup = {18'd173710, 18'd76277};
      9'd292: seed_lookup = {18'd173413, 18'd75887};
      9'd293: seed_lookup = {18'd173118, 18'd75500};
      9'd294: seed_lookup = {18'd172823, 18'd75115};
      9'd295: seed_lookup = {18'd172531, 18'd74735};
      9'd296: seed_lookup = {18'd172239, 18'd74356};
      9'd297: seed_lookup = {18'd171950, 18'd73982};
      9'd298: seed_lookup = {18'd171661, 18'd73610};
      9'd299: seed_lookup = {18'd171375, 18'd73242};
      9'd300: seed_lookup = {18'd171089, 18'd72876};
      9'd301: seed_lookup = {18'd170805, 18'd72514};
      9'd302: seed_lookup = {18'd170523, 18'd72155};
      9'd303: seed_lookup = {18'd170242, 18'd71799};
      9'd304: seed_lookup = {18'd169962, 18'd71446};
      9'd305: seed_lookup = {18'd169683, 18'd71094};
      9'd306: seed_lookup = {18'd169406, 18'd70747};
      9'd307: seed_lookup = {18'd169131, 18'd70403};
      9'd308: seed_lookup = {18'd168856, 18'd70060};
      9'd309: seed_lookup = {18'd168583, 18'd69721};
      9'd310: seed_lookup = {18'd168312, 18'd69385};
      9'd311: seed_lookup = {18'd168041, 18'd69050};
      9'd312: seed_lookup = {18'd167772, 18'd68719};
      9'd313: seed_lookup = {18'd167504, 18'd68390};
      9'd314: seed_lookup = {18'd167238, 18'd68065};
      9'd315: seed_lookup = {18'd166973, 18'd67742};
      9'd316: seed_lookup = {18'd166709, 18'd67421};
      9'd317: seed_lookup = {18'd166446, 18'd67103};
      9'd318: seed_lookup = {18'd166184, 18'd66786};
      9'd319: seed_lookup = {18'd165924, 18'd66473};
      9'd320: seed_lookup = {18'd165665, 18'd66163};
      9'd321: seed_lookup = {18'd165407, 18'd65854};
      9'd322: seed_lookup = {18'd165151, 18'd65549};
      9'd323: seed_lookup = {18'd164895, 18'd65244};
      9'd324: seed_lookup = {18'd164641, 18'd64943};
      9'd325: seed_lookup = {18'd164388, 18'd64644};
      9'd326: seed_lookup = {18'd164136, 18'd64348};
      9'd327: seed_lookup = {18'd163885, 18'd64053};
      9'd328: seed_lookup = {18'd163635, 18'd63760};
      9'd329: seed_lookup = {18'd163387, 18'd63471};
      9'd330: seed_lookup = {18'd163140, 18'd63183};
      9'd331: seed_lookup = {18'd162893, 18'd62897};
      9'd332: seed_lookup = {18'd162648, 18'd62613};
      9'd333: seed_lookup = {18'd162404, 18'd62332};
      9'd334: seed_lookup = {18'd162161, 18'd62053};
      9'd335: seed_lookup = {18'd161919, 18'd61775};
      9'd336: seed_lookup = {18'd161679, 18'd61501};
      9'd337: seed_lookup = {18'd161439, 18'd61227};
      9'd338: seed_lookup = {18'd161200, 18'd60956};
      9'd339: seed_lookup = {18'd160963, 18'd60687};
      9'd340: seed_lookup = {18'd160726, 18'd60420};
      9'd341: seed_lookup = {18'd160491, 18'd60155};
      9'd342: seed_lookup = {18'd160256, 18'd59891};
      9'd343: seed_lookup = {18'd160023, 18'd59630};
      9'd344: seed_lookup = {18'd159790, 18'd59370};
      9'd345: seed_lookup = {18'd159559, 18'd59113};
      9'd346: seed_lookup = {18'd159328, 18'd58857};
      9'd347: seed_lookup = {18'd159099, 18'd58603};
      9'd348: seed_lookup = {18'd158871, 18'd58352};
      9'd349: seed_lookup = {18'd158643, 18'd58101};
      9'd350: seed_lookup = {18'd158417, 18'd57853};
      9'd351: seed_lookup = {18'd158191, 18'd57606};
      9'd352: seed_lookup = {18'd157967, 18'd57361};
      9'd353: seed_lookup = {18'd157743, 18'd57118};
      9'd354: seed_lookup = {18'd157520, 18'd56876};
      9'd355: seed_lookup = {18'd157299, 18'd56637};
      9'd356: seed_lookup = {18'd157078, 18'd56398};
      9'd357: seed_lookup = {18'd156858, 18'd56162};
      9'd358: seed_lookup = {18'd156639, 18'd55927};
      9'd359: seed_lookup = {18'd156421, 18'd55694};
      9'd360: seed_lookup = {18'd156204, 18'd55462};
      9'd361: seed_lookup = {18'd155988, 18'd55232};
      9'd362: seed_lookup = {18'd155773, 18'd55004};
      9'd363: seed_lookup = {18'd155558, 18'd54777};
      9'd364: seed_lookup = {18'd155345, 18'd54552};
      9'd365: seed_lookup = {18'd155132, 18'd54328};
      9'd366: seed_lookup = {18'd154920, 18'd54106};
      9'd367: seed_lookup = {18'd154709, 18'd53885};
      9'd368: seed_lookup = {18'd154499, 18'd53666};
      9'd369: seed_lookup = {18'd154290, 18'd53448};
      9'd370: seed_lookup = {18'd154082, 18'd53232};
      9'd371: seed_lookup = {18'd153874, 18'd53017};
      9'd372: seed_lookup = {18'd153667, 18'd52803};
      9'd373: seed_lookup = {18'd153462, 18'd52592};
      9'd374: seed_lookup = {18'd153257, 18'd52382};
      9'd375: seed_lookup = {18'd153052, 18'd52172};
      9'd376: seed_lookup = {18'd152849, 18'd51965};
      9'd377: seed_lookup = {18'd152646, 18'd51758};
      9'd378: seed_lookup = {18'd152445, 18'd51554};
      9'd379: seed_lookup = {18'd152244, 18'd51350};
      9'd380: seed_lookup = {18'd152043, 18'd51147};
      9'd381: seed_lookup = {18'd151844, 18'd50946};
      9'd382: seed_lookup = {18'd151645, 18'd50746};
      9'd383: seed_lookup = {18'd151448, 18'd50549};
      9'd384: seed_lookup = {18'd151251, 18'd50352};
      9'd385: seed_lookup = {18'd151054, 18'd50155};
      9'd386: seed_lookup = {18'd150859, 18'd49961};
      9'd387: seed_lookup = {18'd150664, 18'd49768};
      9'd388: seed_lookup = {18'd150470, 18'd49576};
      9'd389: seed_lookup = {18'd150277, 18'd49385};
      9'd390: seed_lookup = {18'd150084, 18'd49195};
      9'd391: seed_lookup = {18'd149892, 18'd49007};
      9'd392: seed_lookup = {18'd149701, 18'd48820};
      9'd393: seed_lookup = {18'd149511, 18'd48634};
      9'd394: seed_lookup = {18'd149321, 18'd48449};
      9'd395: seed_lookup = {18'd149132, 18'd48265};
      9'd396: seed_lookup = {18'd148944, 18'd48083};
      9'd397: seed_lookup = {18'd148757, 18'd47902};
      9'd398: seed_lookup = {18'd148570, 18'd47721};
      9'd399: seed_lookup = {18'd148384, 18'd47542};
      9'd400: seed_lookup = {18'd148198, 18'd47364};
      9'd401: seed_lookup = {18'd148014, 18'd47188};
      9'd402: seed_lookup = {18'd147830, 18'd47012};
      9'd403: seed_lookup = {18'd147647, 18'd46838};
      9'd404: seed_lookup = {18'd147464, 18'd46664};
      9'd405: seed_lookup = {18'd147282, 18'd46491};
      9'd406: seed_lookup = {18'd147101, 18'd46320};
      9'd407: seed_lookup = {18'd146920, 18'd46149};
      9'd408: seed_lookup = {18'd146740, 18'd45980};
      9'd409: seed_lookup = {18'd146561, 18'd45812};
      9'd410: seed_lookup = {18'd146382, 18'd45644};
      9'd411: seed_lookup = {18'd146204, 18'd45478};
      9'd412: seed_lookup = {18'd146027, 18'd45313};
      9'd413: seed_lookup = {18'd145850, 18'd45148};
      9'd414: seed_lookup = {18'd145674, 18'd44985};
      9'd415: seed_lookup = {18'd145499, 18'd44823};
      9'd416: seed_lookup = {18'd145324, 18'd44661};
      9'd417: seed_lookup = {18'd145150, 18'd44501};
      9'd418: seed_lookup = {18'd144976, 18'd44341};
      9'd419: seed_lookup = {18'd144803, 18'd44183};
      9'd420: seed_lookup = {18'd144631, 18'd44026};
      9'd421: seed_lookup = {18'd144460, 18'd43870};
      9'd422: seed_lookup = {18'd144288, 18'd43713};
      9'd423: seed_lookup = {18'd144118, 18'd43559};
      9'd424: seed_lookup = {18'd143948, 18'd43405};
      9'd425: seed_lookup = {18'd143779, 18'd43252};
      9'd426: seed_lookup = {18'd143610, 18'd43100};
      9'd427: seed_lookup = {18'd143442, 18'd42949};
      9'd428: seed_lookup = {18'd143275, 18'd42799};
      9'd429: seed_lookup = {18'd143108, 18'd42649};
      9'd430: seed_lookup = {18'd142942, 18'd42501};
      9'd431: seed_lookup = {18'd142776, 18'd42353};
      9'd432: seed_lookup = {18'd142611, 18'd42206};
      9'd433: seed_lookup = {18'd142446, 18'd42060};
      9'd434: seed_lookup = {18'd142282, 18'd41915};
      9'd435: seed_lookup = {18'd142119, 18'd41771};
      9'd436: seed_lookup = {18'd141956, 18'd41628};
      9'd437: seed_lookup = {18'd141793, 18'd41484};
      9'd438: seed_lookup = {18'd141632, 18'd41343};
      9'd439: seed_lookup = {18'd141470, 18'd41202};
      9'd440: seed_lookup = {18'd141310, 18'd41062};
      9'd441: seed_lookup = {18'd141150, 18'd40923};
      9'd442: seed_lookup = {18'd140990, 18'd40784};
      9'd443: seed_lookup = {18'd140831, 18'd40646};
      9'd444: seed_lookup = {18'd140672, 18'd40508};
      9'd445: seed_lookup = {18'd140514, 18'd40372};
      9'd446: seed_lookup = {18'd140357, 18'd40237};
      9'd447: seed_lookup = {18'd140200, 18'd40102};
      9'd448: seed_lookup = {18'd140044, 18'd39968};
      9'd449: seed_lookup = {18'd139888, 18'd39835};
      9'd450: seed_lookup = {18'd139733, 18'd39702};
      9'd451: seed_lookup = {18'd139578, 18'd39570};
      9'd452: seed_lookup = {18'd139423, 18'd39439};
      9'd453: seed_lookup = {18'd139270, 18'd39309};
      9'd454: seed_lookup = {18'd139116, 18'd39179};
      9'd455: seed_lookup = {18'd138964, 18'd39051};
      9'd456: seed_lookup = {18'd138811, 18'd38922};
      9'd457: seed_lookup = {18'd138659, 18'd38794};
      9'd458: seed_lookup = {18'd138508, 18'd38667};
      9'd459: seed_lookup = {18'd138357, 18'd38541};
      9'd460: seed_lookup = {18'd138207, 18'd38416};
      9'd461: seed_lookup = {18'd138057, 18'd38291};
      9'd462: seed_lookup = {18'd137908, 18'd38167};
      9'd463: seed_lookup = {18'd137759, 18'd38043};
      9'd464: seed_lookup = {18'd137611, 18'd37921};
      9'd465: seed_lookup = {18'd137463, 18'd37799};
      9'd466: seed_lookup = {18'd137315, 18'd37677};
      9'd467: seed_lookup = {18'd137168, 18'd37556};
      9'd468: seed_lookup = {18'd137022, 18'd37436};
      9'd469: seed_lookup = {18'd136876, 18'd37317};
      9'd470: seed_lookup = {18'd136730, 18'd37197};
      9'd471: seed_lookup = {18'd136585, 18'd37079};
      9'd472: seed_lookup = {18'd136441, 18'd36962};
      9'd473: seed_lookup = {18'd136297, 18'd36845};
      9'd474: seed_lookup = {18'd136153, 18'd36728};
      9'd475: seed_lookup = {18'd136010, 18'd36613};
      9'd476: seed_lookup = {18'd135867, 18'd36497};
      9'd477: seed_lookup = {18'd135725, 18'd36383};
      9'd478: seed_lookup = {18'd135583, 18'd36269};
      9'd479: seed_lookup = {18'd135441, 18'd36155};
      9'd480: seed_lookup = {18'd135300, 18'd36042};
      9'd481: seed_lookup = {18'd135160, 18'd35931};
      9'd482: seed_lookup = {18'd135019, 18'd35818};
      9'd483: seed_lookup = {18'd134880, 18'd35708};
      9'd484: seed_lookup = {18'd134740, 18'd35597};
      9'd485: seed_lookup = {18'd134602, 18'd35487};
      9'd486: seed_lookup = {18'd134463, 18'd35378};
      9'd487: seed_lookup = {18'd134325, 18'd35269};
      9'd488: seed_lookup = {18'd134188, 18'd35161};
      9'd489: seed_lookup = {18'd134051, 18'd35053};
      9'd490: seed_lookup = {18'd133914, 18'd34946};
      9'd491: seed_lookup = {18'd133778, 18'd34840};
      9'd492: seed_lookup = {18'd133642, 18'd34734};
      9'd493: seed_lookup = {18'd133506, 18'd34628};
      9'd494: seed_lookup = {18'd133371, 18'd34523};
      9'd495: seed_lookup = {18'd133236, 18'd34418};
      9'd496: seed_lookup = {18'd133102, 18'd34314};
      9'd497: seed_lookup = {18'd132968, 18'd34211};
      9'd498: seed_lookup = {18'd132835, 18'd34108};
      9'd499: seed_lookup = {18'd132702, 18'd34006};
      9'd500: seed_lookup = {18'd132569, 18'd33904};
      9'd501: seed_lookup = {18'd132437, 18'd33802};
      9'd502: seed_lookup = {18'd132305, 18'd33701};
      9'd503: seed_lookup = {18'd132174, 18'd33601};
      9'd504: seed_lookup = {18'd132043, 18'd33502};
      9'd505: seed_lookup = {18'd131912, 18'd33402};
      9'd506: seed_lookup = {18'd131782, 18'd33303};
      9'd507: seed_lookup = {18'd131652, 18'd33205};
      9'd508: seed_lookup = {18'd131522, 18'd33107};
      9'd509: seed_lookup = {18'd131393, 18'd33009};
      9'd510: seed_lookup = {18'd131264, 18'd32912};
      9'd511: seed_lookup = {18'd131136, 18'd32816};
      default: seed_lookup = '0;
    endcase
  endfunction

  // VALID PIPE
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // S1 LEADING ONE AND NORMALIZE
  logic [  LeadW-1:0] lead;
  logic [IN_W+UW-1:0] x_wide;
  logic [IN_W+UW-1:0] x_norm;
  logic               odd_s1;

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (in_x[bit_index]) begin
        lead = LeadW'(bit_index);
      end
    end
  end

  assign x_wide = {2'b00, in_x, {(UW - 2) {1'b0}}};
  assign x_norm = x_wide >> {lead[LeadW-1:1], 1'b0};

  always_ff @(posedge clk) begin
    if (in_valid) begin
      norm_u_s1 <= x_norm[UW-1:0];
      norm_k_s1 <= KW'(lead[LeadW-1:1]);
      odd_s1    <= lead[0];
    end
  end

  // S2 SEED
  logic [  35:0] seed;
  logic [  17:0] y0_s2;
  logic [  17:0] cube_s2;
  logic [UW-1:0] u_s2;
  logic [KW-1:0] k_s2;

  assign seed = seed_lookup({odd_s1, odd_s1 ? norm_u_s1[16:9] : norm_u_s1[15:8]});

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      y0_s2   <= seed[35:18];
      cube_s2 <= seed[17:0];
      u_s2    <= norm_u_s1;
      k_s2    <= norm_k_s1;
    end
  end

  // S3 NEWTON PRODUCT, u * y0^3 as Q2.34
  logic [  35:0] prod_s3;
  logic [  17:0] y0_s3;
  logic [KW-1:0] k_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      prod_s3 <= u_s2 * cube_s2;
      y0_s3   <= y0_s2;
      k_s3    <= k_s2;
    end
  end

  // S4 NEWTON STEP, y = 1.5 y0 - u y0^3 / 2, rounded to Q0.17
  localparam logic [YW-1:0] YMax = '1;

  logic [37:0] y1_full;
  logic [19:0] y1_round;

  assign y1_full  = {3'b0, y0_s3, 17'b0} + {4'b0, y0_s3, 16'b0} - {2'b0, prod_s3} + 38'(1 << 17);
  assign y1_round = y1_full[37:18];

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      out_y <= (y1_round > 20'(YMax)) ? YMax : y1_round[YW-1:0];
      out_k <= k_s3;
    end
  end

  assign out_valid = valid_s4;

  // Bits below the kept precision.
  logic unused_bits;

  assign unused_bits = ^{x_norm[IN_W+UW-1:UW], y1_full[17:0]};

endmodule

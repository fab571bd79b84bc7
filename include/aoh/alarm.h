/* Alora-OHP region 1: consequent actions and interrupts */

#ifndef AOH_ALARM_H
#define AOH_ALARM_H

#define AOH_ALARM_IRQ_CTRL       0x0000u
#define AOH_ALARM_IRQ_STATUS     0x0004u
#define AOH_ALARM_SLOT_MASK      0x0008u
#define AOH_ALARM_PORT_MASK      0x000Cu
#define AOH_ALARM_GROUP_SUMMARY  0x0010u
#define AOH_ALARM_STATUS         0x0014u
#define AOH_ALARM_CA_ENABLE      0x0018u
#define AOH_ALARM_PORT_STATE(p)  (0x0040u + 4u * (p))
#define AOH_ALARM_PORT_EVENT(p)  (0x0050u + 4u * (p))
#define AOH_ALARM_SNAPSHOT(w)    (0x0100u + 4u * (w))
#define AOH_ALARM_SEL_SF(w)      (0x0180u + 4u * (w))
#define AOH_ALARM_SEL_SD(w)      (0x0200u + 4u * (w))
#define AOH_ALARM_SLOT_STATE(s)  (0x1000u + 4u * (s))
#define AOH_ALARM_SLOT_EVENT(s)  (0x2000u + 4u * (s))

#define AOH_ALARM_IRQ_CTRL_EN    (1u << 0)
#define AOH_ALARM_IRQ_STATUS_VT  (1u << 4)
#define AOH_ALARM_IRQ_STATUS_IRQ (1u << 8)

#define AOH_ALARM_STATUS_RX_LOST    (1u << 0)
#define AOH_ALARM_STATUS_SWEEP_SEEN (1u << 1)

/* Optional AIS actions of CA_ENABLE, one bit per port */
#define AOH_ALARM_CA_SDH_TIM_AIS(p)    (1u << (0 + (p)))
#define AOH_ALARM_CA_SONET_TIM_AIS(p)  (1u << (4 + (p)))
#define AOH_ALARM_CA_SONET_UNEQ_AIS(p) (1u << (8 + (p)))
#define AOH_ALARM_CA_SDH_TIM_S_AIS(p)  (1u << (12 + (p)))
#define AOH_ALARM_CA_ENABLE_RESET      0xF00Fu

/* Slot flags of SLOT_STATE, SLOT_EVENT and SLOT_MASK */
#define AOH_ALARM_SLOT_AIS_P     (1u << 0)
#define AOH_ALARM_SLOT_LOP_P     (1u << 1)
#define AOH_ALARM_SLOT_UNEQ_P    (1u << 2)
#define AOH_ALARM_SLOT_PLM_P     (1u << 3)
#define AOH_ALARM_SLOT_TIM_P     (1u << 4)
#define AOH_ALARM_SLOT_VC_AIS    (1u << 5)
#define AOH_ALARM_SLOT_RDI_P     (1u << 6)
#define AOH_ALARM_SLOT_PDI_P     (1u << 7)
#define AOH_ALARM_SLOT_LOM       (1u << 8)
#define AOH_ALARM_SLOT_CA_AIS    (1u << 16)
#define AOH_ALARM_SLOT_CA_RDI    (1u << 17)
#define AOH_ALARM_SLOT_CA_ERDI_SHIFT 18
#define AOH_ALARM_SLOT_CA_ERDI_MASK  (0x7u << 18)
#define AOH_ALARM_SLOT_SF        (1u << 21)
#define AOH_ALARM_SLOT_SD        (1u << 22)

/* Port flags of PORT_STATE, PORT_EVENT and PORT_MASK */
#define AOH_ALARM_PORT_LOS       (1u << 0)
#define AOH_ALARM_PORT_OOF       (1u << 1)
#define AOH_ALARM_PORT_LOF       (1u << 2)
#define AOH_ALARM_PORT_TIM_S     (1u << 3)
#define AOH_ALARM_PORT_AIS_L     (1u << 4)
#define AOH_ALARM_PORT_RDI_L     (1u << 5)
#define AOH_ALARM_PORT_RX_LOST   (1u << 6)
#define AOH_ALARM_PORT_RDI_L_SENT (1u << 16)
#define AOH_ALARM_PORT_SF        (1u << 17)
#define AOH_ALARM_PORT_SD        (1u << 18)

#endif
